// Correction records and bit rewrites for the two memories of a tile.
module rp_tile_maint
  import rp_pkg::*;
#(
    parameter int BIT_W = $clog2(MEM_W)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_slot,  // maintenance slot of the array
    input logic i_arm,  // the slot may arm a rewrite
    input logic [MEM_ADDR_W:0] i_scrub_addr,  // memory in the LSB
    input logic i_grant,  // maintenance owns the port this cycle
    output logic o_fix,  // granted op is a bit rewrite
    output logic o_mem,
    output logic [MEM_ADDR_W-1:0] o_addr,
    output logic [BIT_W-1:0] o_bit_idx,
    output logic o_bit_value,
    output logic [2:0] o_armed,  // copies of the armed flag
    input logic i_exec_chk,  // SRAM stage holds an execution read
    input logic i_scrub_chk,  // SRAM stage holds a scrub read
    input logic i_fix_busy,  // a rewrite took the port 1 or 2 cycles ago
    input logic i_fix_chk,  // the rewrite is in the decode cycle
    input logic i_chk_mem,
    input logic [MEM_ADDR_W-1:0] i_chk_addr,
    input logic [1:0] i_chk_written,  // by a command the cycle before
    input logic [1:0] i_single,
    input logic [1:0] i_double,
    input logic [1:0][MEM_W-1:0] i_fix_mask,  // {check, data} layout, zero-extended
    input logic [1:0][MEM_W-1:0] i_code,
    input logic i_cmd_wr,
    input logic i_cmd_mem,
    input logic [MEM_ADDR_W-1:0] i_cmd_addr,
    output logic o_scrub_ce,
    output logic o_scrub_ue,
    output logic [MEM_ADDR_W-1:0] o_scrub_ue_addr,  // with o_scrub_ue
    output logic o_scrub_ue_mem,
    output logic o_stuck,
    output logic o_tmr_mismatch
);

  localparam int SCHED = 0;

  typedef struct packed {
    logic                  valid;
    logic                  mem;
    logic [MEM_ADDR_W-1:0] addr;
    logic [BIT_W-1:0]      bit_idx;
  } bit_loc_t;

  typedef struct packed {
    bit_loc_t loc;
    logic     armed;  // rewrite in the next slot
    logic     value;
  } fix_t;

  // Rewritten bit under watch, or a stuck bit blocked until the pass ends
  typedef struct packed {
    logic     blocked;
    bit_loc_t loc;
  } stuck_rec_t;

  // Decode result of one memory per read, checked one cycle after the decode
  typedef struct packed {
    logic                  checked;  // read by execution or scrub
    logic                  found;    // single error found, word not written since the read
    logic                  mem;
    logic [MEM_ADDR_W-1:0] addr;
    logic [BIT_W-1:0]      bit_idx;
    logic                  value;    // correct value of the wrong bit
  } chk_t;

  function automatic logic [BIT_W-1:0] one_hot_index(input logic [MEM_W-1:0] mask);
    logic [BIT_W-1:0] index;
    index = '0;
    for (int i = 0; i < MEM_W; i++) begin
      if (mask[i]) index = index | BIT_W'(i);
    end
    return index;
  endfunction

  // STATE
  fix_t             pend_q;
  fix_t             pend_nxt;
  stuck_rec_t       watch_q;
  stuck_rec_t       watch_nxt;
  chk_t             chk_q;
  chk_t             chk_nxt;
  logic             pend_mismatch;
  logic             watch_mismatch;
  logic             chk_mismatch;

  /* verilator lint_off PINCONNECTEMPTY */
  fix_t       [2:0] pend_copy;

  rp_tmr_reg #(
      .WIDTH($bits(fix_t))
  ) u_pend (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (pend_nxt),
      .o_q       (pend_q),
      .o_copy    (pend_copy),
      .o_mismatch(pend_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH($bits(stuck_rec_t))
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

  // OPERATION OF THE SLOT
  // Only a correction armed in an earlier slot is rewritten, and the armed flag is reported to
  // the sequencer at once, which holds the scrub address while any tile is armed.
  logic fix_due;
  logic pass_end;

  assign fix_due     = pend_q.loc.valid && pend_q.armed;
  assign o_fix       = fix_due;
  assign o_mem       = fix_due ? pend_q.loc.mem : i_scrub_addr[0];
  assign o_addr      = fix_due ? pend_q.loc.addr : i_scrub_addr[MEM_ADDR_W:1];
  assign o_bit_idx   = pend_q.loc.bit_idx;
  assign o_bit_value = pend_q.value;
  assign pass_end    = i_scrub_chk && i_chk_mem && (i_chk_addr == '1);

  for (genvar k = 0; k < 3; k++) begin : g_armed
    assign o_armed[k] = pend_copy[k].armed;
  end

  // CHECK SELECTION
  // Only one memory of a read goes on to the check stage. An execution read that covers the
  // watched word keeps the watched memory, otherwise the schedule word wins if it has an error.
  // A weight error passed over here is found again by a later read.
  logic                  watch_on;
  logic                  block_on;
  logic                  sel_mem;
  logic [1:0][BIT_W-1:0] mem_bit_idx;
  logic [1:0]            mem_value;

  assign watch_on = watch_q.loc.valid && !watch_q.blocked;
  assign block_on = watch_q.loc.valid && watch_q.blocked;

  always_comb begin
    sel_mem = i_chk_mem;
    if (i_exec_chk) begin
      if (watch_on && (watch_q.loc.addr == i_chk_addr)) sel_mem = watch_q.loc.mem;
      else sel_mem = !i_single[SCHED];
    end
  end

  // The bit index and value of both memories are formed before the selection, because the
  // select waits for the schedule decode and would otherwise lengthen the path to the check.
  for (genvar m = 0; m < 2; m++) begin : g_chk_mem
    assign mem_bit_idx[m] = one_hot_index(i_fix_mask[m]);
    assign mem_value[m]   = |(i_fix_mask[m] & ~i_code[m]);
  end

  assign chk_nxt.checked = i_exec_chk || i_scrub_chk;
  assign chk_nxt.found   = chk_nxt.checked && i_single[sel_mem] && !i_chk_written[sel_mem]
      && !(i_cmd_wr && (i_cmd_mem == sel_mem) && (i_cmd_addr == i_chk_addr));
  assign chk_nxt.mem = sel_mem;
  assign chk_nxt.addr = i_chk_addr;
  assign chk_nxt.bit_idx = mem_bit_idx[sel_mem];
  assign chk_nxt.value = mem_value[sel_mem];

  // CHECK OF THE REGISTERED WORD
  logic stale;
  logic watched;
  logic stuck;
  logic blocked;
  logic record;
  logic same_loc;

  assign same_loc = (watch_q.loc.mem == chk_q.mem) && (watch_q.loc.addr == chk_q.addr);
  assign stale = i_cmd_wr && (i_cmd_mem == chk_q.mem) && (i_cmd_addr == chk_q.addr);
  assign watched = chk_q.checked && watch_on && same_loc;
  assign stuck = watched && chk_q.found && (chk_q.bit_idx == watch_q.loc.bit_idx);
  assign blocked = block_on && same_loc && (chk_q.bit_idx == watch_q.loc.bit_idx);
  assign record = chk_q.found && !stale && !stuck && !blocked;

  // PENDING CORRECTION
  // A record is taken only while none is held at the start of the cycle and no rewrite was
  // granted in the two cycles before. Up to then the check stage can hold a read of the word
  // issued ahead of its rewrite, which must not be recorded again.
  logic cmd_hits_pend;

  assign cmd_hits_pend = i_cmd_wr && (i_cmd_mem == pend_q.loc.mem)
      && (i_cmd_addr == pend_q.loc.addr);

  always_comb begin
    pend_nxt = pend_q;
    if (i_slot && i_arm && pend_q.loc.valid) begin
      pend_nxt.armed = 1'b1;
    end
    if ((i_grant && fix_due) || cmd_hits_pend) begin
      pend_nxt.loc.valid = 1'b0;
      pend_nxt.armed     = 1'b0;
    end
    if (!pend_q.loc.valid && !i_fix_busy && record) begin
      pend_nxt.loc.valid   = 1'b1;
      pend_nxt.loc.mem     = chk_q.mem;
      pend_nxt.loc.addr    = chk_q.addr;
      pend_nxt.loc.bit_idx = chk_q.bit_idx;
      pend_nxt.armed       = 1'b0;
      pend_nxt.value       = chk_q.value;
    end
  end

  // WATCH AND STUCK BIT BLOCK
  // The watch is armed two cycles after the rewrite, so the read issued just ahead of the
  // rewrite, which reaches the check stage then, is not taken for the first read after it.
  // A command write in the cycle after the rewrite shows in the written flags.
  // The cleared pending record still holds the rewritten location. One record serves both,
  // so a rewrite made while a stuck bit is blocked goes unwatched until the pass ends.
  logic cmd_hits_watch;

  assign cmd_hits_watch = i_cmd_wr && (i_cmd_mem == watch_q.loc.mem)
      && (i_cmd_addr == watch_q.loc.addr);

  always_comb begin
    watch_nxt = watch_q;
    if (watch_on && (watched || cmd_hits_watch)) begin
      watch_nxt.loc.valid = 1'b0;
    end
    if (block_on && pass_end) begin
      watch_nxt.loc.valid = 1'b0;
    end
    if (stuck) begin
      watch_nxt.loc.valid = 1'b1;
      watch_nxt.blocked   = 1'b1;
    end
    if (i_fix_chk && !(watch_nxt.loc.valid && watch_nxt.blocked)) begin
      watch_nxt.blocked   = 1'b0;
      watch_nxt.loc       = pend_q.loc;
      watch_nxt.loc.valid = !cmd_hits_pend && !i_chk_written[pend_q.loc.mem];
    end
  end

  // EVENTS
  typedef struct packed {
    logic scrub_ce;
    logic scrub_ue;
    logic stuck;
  } event_t;

  event_t event_nxt;
  event_t event_q;
  logic   event_mismatch;

  assign event_nxt.scrub_ce = i_scrub_chk && i_single[i_chk_mem];
  assign event_nxt.scrub_ue = i_scrub_chk && i_double[i_chk_mem];
  assign event_nxt.stuck    = stuck;

  /* verilator lint_off PINCONNECTEMPTY */
  rp_tmr_reg #(
      .WIDTH($bits(event_t))
  ) u_event (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (event_nxt),
      .o_q       (event_q),
      .o_copy    (),
      .o_mismatch(event_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_scrub_ce = event_q.scrub_ce;
  assign o_scrub_ue = event_q.scrub_ue;
  assign o_stuck = event_q.stuck;

  // The check register takes the scrubbed word in the cycle the event register takes its
  // finding, so it names the word of a scrub event without flops of its own.
  assign o_scrub_ue_addr = chk_q.addr;
  assign o_scrub_ue_mem = chk_q.mem;
  assign o_tmr_mismatch = pend_mismatch || watch_mismatch || chk_mismatch || event_mismatch;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_arm_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot |=> !i_slot [* 3]);

  a_one_read_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_exec_chk && i_scrub_chk));

  a_fix_armed_earlier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_grant && fix_due) |-> $past(
      pend_q.armed
  ));

  a_no_stale_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_grant && fix_due) |-> (pend_nxt.loc.valid == 1'b0));

  a_no_record_after_fix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fix_busy |-> (pend_nxt.loc.valid == 1'b0));

  a_watch_location_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_grant && fix_due) |=> $stable(
      {pend_q.loc.mem, pend_q.loc.addr, pend_q.loc.bit_idx}
  ));

  a_ue_names_scrub_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_scrub_ue |-> $past(
      i_scrub_chk
  ) && (o_scrub_ue_addr == $past(
      i_chk_addr
  )) && (o_scrub_ue_mem == $past(
      i_chk_mem
  )));

  a_one_fix_mask_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_exec_chk || i_scrub_chk) |-> $onehot0(
      i_fix_mask[sel_mem]
  ));
`endif

endmodule
