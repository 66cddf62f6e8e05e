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
    logic               fix_sent;   // a rewrite took the port last cycle
    logic               pass_sent;  // the last word of a pass was granted last cycle
    logic [SCRUB_W-1:0] ptr;
  } scrub_t;

  // Decode results of one read, checked one cycle after the decode
  typedef struct packed {
    logic [1:0]            checked;  // memories read by execution or scrub
    logic [1:0]            found;    // single error found
    logic [1:0]            stale;    // written by a command while in the SRAM stage
    logic [MEM_ADDR_W-1:0] addr;
    logic [1:0][BIT_W-1:0] bit_idx;
  } chk_t;

  // STATE
  fix_t     pend_q;
  fix_t     pend_nxt;
  bit_loc_t watch_q;
  bit_loc_t watch_nxt;
  bit_loc_t block_q;
  bit_loc_t block_nxt;
  scrub_t   scrub_q;
  scrub_t   scrub_nxt;
  chk_t     chk_q;
  chk_t     chk_nxt;
  logic     pend_mismatch;
  logic     watch_mismatch;
  logic     block_mismatch;
  logic     scrub_mismatch;
  logic     chk_mismatch;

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

  rp_tmr_reg #(
      .WIDTH($bits(chk_t))
  ) u_chk (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (chk_nxt),
      .o_q       (chk_q),
      .o_copy    (),
      .o_mismatch(chk_mismatch)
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

  // CHECK STAGE
  // The SRAM read and decode leave no time for the maintenance update, so the decode results
  // are registered first. A command write to the word in the SRAM stage marks it stale here.
  logic [1:0] chk_value_r;

  for (genvar m = 0; m < 2; m++) begin : g_capture
    assign chk_nxt.checked[m] = i_exec_chk || (i_scrub_chk && (i_chk_mem == 1'(m)));
    assign chk_nxt.found[m]   = chk_nxt.checked[m] && i_single[m];
    assign chk_nxt.stale[m]   = i_cmd_wr && (i_cmd_mem == 1'(m)) && (i_cmd_addr == i_chk_addr);
  end

  assign chk_nxt.addr    = i_chk_addr;
  assign chk_nxt.bit_idx = i_fixed_idx;

  always_ff @(posedge i_clk) begin
    chk_value_r <= i_fixed_value;
  end

  // CHECK OF THE REGISTERED WORD
  logic [1:0] stale;
  logic [1:0] watched;
  logic [1:0] stuck;
  logic [1:0] blocked;
  logic [1:0] record;

  for (genvar m = 0; m < 2; m++) begin : g_check
    assign stale[m] = chk_q.stale[m]
        || (i_cmd_wr && (i_cmd_mem == 1'(m)) && (i_cmd_addr == chk_q.addr));
    assign watched[m] = chk_q.checked[m] && watch_q.valid && (watch_q.mem == 1'(m))
        && (watch_q.addr == chk_q.addr);
    assign stuck[m] = watched[m] && chk_q.found[m] && (chk_q.bit_idx[m] == watch_q.bit_idx);
    assign blocked[m] = block_q.valid && (block_q.mem == 1'(m)) && (block_q.addr == chk_q.addr)
        && (block_q.bit_idx == chk_q.bit_idx[m]);
    assign record[m] = chk_q.found[m] && !stale[m] && !stuck[m] && !blocked[m];
  end

  // PENDING CORRECTION
  // A record is taken only while none is held at the start of the cycle and no rewrite was
  // granted the cycle before. Up to then the check stage can hold a read of the word issued
  // ahead of its rewrite, which must not be recorded again.
  logic cmd_hits_pend;

  assign cmd_hits_pend = i_cmd_wr && (i_cmd_mem == pend_q.loc.mem)
      && (i_cmd_addr == pend_q.loc.addr);

  always_comb begin
    pend_nxt = pend_q;
    if ((i_grant && fix_due) || cmd_hits_pend) begin
      pend_nxt.loc.valid = 1'b0;
    end

    if (!pend_q.loc.valid && !scrub_q.fix_sent) begin
      if (record[0]) begin
        pend_nxt.loc.valid   = 1'b1;
        pend_nxt.loc.mem     = 1'b0;
        pend_nxt.loc.addr    = chk_q.addr;
        pend_nxt.loc.bit_idx = chk_q.bit_idx[0];
        pend_nxt.value       = chk_value_r[0];
      end else if (record[1]) begin
        pend_nxt.loc.valid   = 1'b1;
        pend_nxt.loc.mem     = 1'b1;
        pend_nxt.loc.addr    = chk_q.addr;
        pend_nxt.loc.bit_idx = chk_q.bit_idx[1];
        pend_nxt.value       = chk_value_r[1];
      end
    end
  end

  // REWRITE WATCH
  // The watch is armed one cycle after the rewrite, so the read issued just ahead of the
  // rewrite, which reaches the check stage then, is not taken for the first read after it.
  // The cleared pending record still holds the rewritten location.
  logic cmd_hits_watch;

  assign cmd_hits_watch = i_cmd_wr && (i_cmd_mem == watch_q.mem) && (i_cmd_addr == watch_q.addr);

  always_comb begin
    watch_nxt = watch_q;
    if ((|watched) || cmd_hits_watch) begin
      watch_nxt.valid = 1'b0;
    end
    if (scrub_q.fix_sent) begin
      watch_nxt       = pend_q.loc;
      watch_nxt.valid = !cmd_hits_pend;
    end
  end

  // STUCK BIT BLOCK
  // The block is lifted one cycle after the pass ends, in step with the check stage.
  always_comb begin
    block_nxt = block_q;
    if (scrub_q.pass_sent) begin
      block_nxt.valid = 1'b0;
    end
    if (stuck[0] || stuck[1]) begin
      block_nxt.valid   = 1'b1;
      block_nxt.mem     = stuck[1];
      block_nxt.addr    = chk_q.addr;
      block_nxt.bit_idx = watch_q.bit_idx;
    end
  end

  // SCRUB POINTER
  always_comb begin
    scrub_nxt           = scrub_q;
    scrub_nxt.fix_sent  = i_grant && fix_due;
    scrub_nxt.pass_sent = pass_end;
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

  assign o_scrub_ce = scrub_ce_r;
  assign o_scrub_ue = scrub_ue_r;
  assign o_stuck = stuck_r;
  assign o_tmr_mismatch = pend_mismatch || watch_mismatch || block_mismatch || scrub_mismatch
      || chk_mismatch;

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

  a_no_record_after_fix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scrub_q.fix_sent |-> (pend_nxt.loc.valid == 1'b0));

  a_watch_location_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_grant && fix_due) |=> $stable(
      {pend_q.loc.mem, pend_q.loc.addr, pend_q.loc.bit_idx}
  ));
`endif

endmodule
