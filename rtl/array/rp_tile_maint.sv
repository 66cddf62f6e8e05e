// Scrub and single-bit write-back of the two memories of a tile.
module rp_tile_maint
  import rp_pkg::*;
#(
    parameter int BIT_W = $clog2(MEM_W)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_grant,        // maintenance owns the port this cycle
    output logic                             o_fix,          // granted op is a bit rewrite
    output logic                             o_mem,
    output logic [MEM_ADDR_W-1:0]            o_addr,
    output logic [     BIT_W-1:0]            o_bit_idx,
    output logic                             o_bit_value,
    input  logic                             i_exec_chk,     // SRAM stage holds an execution read
    input  logic                             i_scrub_chk,    // SRAM stage holds a scrub read
    input  logic                             i_chk_mem,
    input  logic [MEM_ADDR_W-1:0]            i_chk_addr,
    input  logic [           1:0]            i_single,
    input  logic [           1:0]            i_double,
    input  logic [           1:0]            i_fixed_value,
    input  logic [           1:0][BIT_W-1:0] i_fixed_idx,
    input  logic                             i_cmd_wr,
    input  logic                             i_cmd_mem,
    input  logic [MEM_ADDR_W-1:0]            i_cmd_addr,
    output logic                             o_scrub_ce,
    output logic                             o_scrub_ue,
    output logic                             o_stuck,
    output logic                             o_tmr_mismatch
);

  localparam int SCRUB_W = MEM_ADDR_W + 1;  // word address and memory, memory in the LSB

  typedef struct packed {
    logic                  valid;
    logic                  mem;
    logic [MEM_ADDR_W-1:0] addr;
    logic [BIT_W-1:0]      bit_idx;
  } bit_loc_t;

  typedef struct packed {
    bit_loc_t loc;
    logic     value;
  } fix_t;

  typedef struct packed {
    logic               after_fix;  // the next granted slot must scrub
    logic [SCRUB_W-1:0] ptr;
  } scrub_t;

  // STATE
  fix_t     pend_q;
  fix_t     pend_nxt;
  bit_loc_t watch_q;
  bit_loc_t watch_nxt;
  bit_loc_t block_q;
  bit_loc_t block_nxt;
  scrub_t   scrub_q;
  scrub_t   scrub_nxt;
  logic     pend_mismatch;
  logic     watch_mismatch;
  logic     block_mismatch;
  logic     scrub_mismatch;

  /* verilator lint_off PINCONNECTEMPTY */
  rp_tmr_reg #(
      .WIDTH($bits(fix_t))
  ) u_pend (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (pend_nxt),
      .o_q       (pend_q),
      .o_copy    (),
      .o_mismatch(pend_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH($bits(bit_loc_t))
  ) u_watch (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (watch_nxt),
      .o_q       (watch_q),
      .o_copy    (),
      .o_mismatch(watch_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH($bits(bit_loc_t))
  ) u_block (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (block_nxt),
      .o_q       (block_q),
      .o_copy    (),
      .o_mismatch(block_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH($bits(scrub_t))
  ) u_scrub (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (scrub_nxt),
      .o_q       (scrub_q),
      .o_copy    (),
      .o_mismatch(scrub_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // OPERATION OF THE NEXT SLOT
  logic fix_due;
  logic pass_end;

  assign fix_due     = pend_q.loc.valid && !scrub_q.after_fix;
  assign o_fix       = fix_due;
  assign o_mem       = fix_due ? pend_q.loc.mem : scrub_q.ptr[0];
  assign o_addr      = fix_due ? pend_q.loc.addr : scrub_q.ptr[SCRUB_W-1:1];
  assign o_bit_idx   = pend_q.loc.bit_idx;
  assign o_bit_value = pend_q.value;
  assign pass_end    = i_grant && !fix_due && (scrub_q.ptr == '1);

  // CHECK OF THE WORD IN THE SRAM STAGE
  logic [1:0] checked;
  logic [1:0] found;
  logic [1:0] stale;
  logic [1:0] watched;
  logic [1:0] stuck;
  logic [1:0] blocked;
  logic [1:0] record;

  for (genvar m = 0; m < 2; m++) begin : g_check
    assign checked[m] = i_exec_chk || (i_scrub_chk && (i_chk_mem == 1'(m)));
    assign found[m] = checked[m] && i_single[m];
    assign stale[m] = i_cmd_wr && (i_cmd_mem == 1'(m)) && (i_cmd_addr == i_chk_addr);
    assign watched[m] = checked[m] && watch_q.valid && (watch_q.mem == 1'(m))
        && (watch_q.addr == i_chk_addr);
    assign stuck[m] = watched[m] && found[m] && (i_fixed_idx[m] == watch_q.bit_idx);
    assign blocked[m] = block_q.valid && (block_q.mem == 1'(m)) && (block_q.addr == i_chk_addr)
        && (block_q.bit_idx == i_fixed_idx[m]);
    assign record[m] = found[m] && !stale[m] && !stuck[m] && !blocked[m];
  end

  // PENDING CORRECTION
  // A record is taken only while none is held at the start of the cycle. In the cycle of a
  // rewrite the SRAM stage can still hold the old word, which must not be recorded again.
  logic cmd_hits_pend;

  assign cmd_hits_pend = i_cmd_wr && (i_cmd_mem == pend_q.loc.mem)
      && (i_cmd_addr == pend_q.loc.addr);

  always_comb begin
    pend_nxt = pend_q;
    if ((i_grant && fix_due) || cmd_hits_pend) begin
      pend_nxt.loc.valid = 1'b0;
    end

    if (!pend_q.loc.valid) begin
      if (record[0]) begin
        pend_nxt.loc.valid   = 1'b1;
        pend_nxt.loc.mem     = 1'b0;
        pend_nxt.loc.addr    = i_chk_addr;
        pend_nxt.loc.bit_idx = i_fixed_idx[0];
        pend_nxt.value       = i_fixed_value[0];
      end else if (record[1]) begin
        pend_nxt.loc.valid   = 1'b1;
        pend_nxt.loc.mem     = 1'b1;
        pend_nxt.loc.addr    = i_chk_addr;
        pend_nxt.loc.bit_idx = i_fixed_idx[1];
        pend_nxt.value       = i_fixed_value[1];
      end
    end
  end

  // REWRITE WATCH
  logic cmd_hits_watch;

  assign cmd_hits_watch = i_cmd_wr && (i_cmd_mem == watch_q.mem) && (i_cmd_addr == watch_q.addr);

  always_comb begin
    watch_nxt = watch_q;
    if ((|watched) || cmd_hits_watch) begin
      watch_nxt.valid = 1'b0;
    end
    if (i_grant && fix_due) begin
      watch_nxt = pend_q.loc;
    end
  end

  // STUCK BIT BLOCK
  always_comb begin
    block_nxt = block_q;
    if (pass_end) begin
      block_nxt.valid = 1'b0;
    end
    if (stuck[0] || stuck[1]) begin
      block_nxt.valid   = 1'b1;
      block_nxt.mem     = stuck[1];
      block_nxt.addr    = i_chk_addr;
      block_nxt.bit_idx = watch_q.bit_idx;
    end
  end

  // SCRUB POINTER
  always_comb begin
    scrub_nxt = scrub_q;
    if (i_grant) begin
      scrub_nxt.after_fix = fix_due;
      if (!fix_due) begin
        scrub_nxt.ptr = scrub_q.ptr + SCRUB_W'(1);
      end
    end
  end

  // EVENTS
  logic scrub_ce_r;
  logic scrub_ue_r;
  logic stuck_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_ce_r <= 1'b0;
      scrub_ue_r <= 1'b0;
      stuck_r    <= 1'b0;
    end else begin
      scrub_ce_r <= i_scrub_chk && i_single[i_chk_mem];
      scrub_ue_r <= i_scrub_chk && i_double[i_chk_mem];
      stuck_r    <= |stuck;
    end
  end

  assign o_scrub_ce     = scrub_ce_r;
  assign o_scrub_ue     = scrub_ue_r;
  assign o_stuck        = stuck_r;
  assign o_tmr_mismatch = pend_mismatch || watch_mismatch || block_mismatch || scrub_mismatch;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_read_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_exec_chk && i_scrub_chk));

  a_fix_then_scrub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_grant && fix_due) |=> scrub_q.after_fix);

  a_scrub_after_fix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scrub_q.after_fix |-> !o_fix);

  a_no_stale_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_grant && fix_due) |-> (pend_nxt.loc.valid == 1'b0));
`endif

endmodule
