// Step counter of one tile, locked to the period syncs of the sequencer.
module rp_tile_ctrl
  import rp_pkg::*;
#(
    parameter int II_MIN = II_MIN_DEFAULT
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  tmr_bit_t        i_sync_start,
    input  tmr_bit_t        i_sync_stop,
    input  tmr_bit_t        i_sync_period,
    input  maint_t    [2:0] i_sync_maint,
    input  mem_addr_t [2:0] i_sync_base,     // with the period sync
    input  ii_t             i_ii,
    output logic            o_rd_en,         // SRAM read, one cycle ahead of the issue cycle
    output mem_addr_t       o_rd_addr,
    output maint_t          o_maint,
    output maint_t          o_maint_next,    // maintenance sync of the next cycle
    output logic            o_running,
    output logic            o_running_next,
    output step_t           o_step,
    output logic            o_lockstep_err,
    output logic            o_tmr_mismatch
);

  localparam int SYNCS = 3;
  localparam int SYNC_START = 2;
  localparam int SYNC_STOP = 1;
  localparam int SYNC_PERIOD = 0;

  // SYNC INPUT REGISTERS
  tmr_bit_t start_copy_r;
  tmr_bit_t stop_copy_r;
  tmr_bit_t period_copy_r;
  maint_t [2:0] maint_copy_r;
  mem_addr_t [2:0] base_copy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_copy_r  <= '0;
      stop_copy_r   <= '0;
      period_copy_r <= '0;
      maint_copy_r  <= '0;
      base_copy_r   <= '0;
    end else begin
      start_copy_r  <= i_sync_start;
      stop_copy_r   <= i_sync_stop;
      period_copy_r <= i_sync_period;
      maint_copy_r  <= i_sync_maint;
      base_copy_r   <= i_sync_base;
    end
  end

  // SYNC VOTE
  logic [      2:0][SYNCS-1:0] sync_copy;
  logic [SYNCS-1:0]            sync_vote;
  logic                        sync_mismatch;

  for (genvar k = 0; k < 3; k++) begin : g_copy
    assign sync_copy[k][SYNC_START]  = start_copy_r[k];
    assign sync_copy[k][SYNC_STOP]   = stop_copy_r[k];
    assign sync_copy[k][SYNC_PERIOD] = period_copy_r[k];
  end

  rp_vote3 #(
      .WIDTH(SYNCS)
  ) u_sync_vote (
      .i_copy    (sync_copy),
      .o_q       (sync_vote),
      .o_mismatch(sync_mismatch)
  );

  logic maint_mismatch;

  rp_vote3 #(
      .WIDTH($bits(maint_t))
  ) u_maint_vote (
      .i_copy    (maint_copy_r),
      .o_q       (o_maint),
      .o_mismatch(maint_mismatch)
  );

  // The base of a period is decided in the cycle that forms its sync, because a swap is
  // taken only if the state and soft reset of that cycle allow it. The read of step 0 leaves
  // in the sync's arrival cycle, so it takes the base from the input copies and the later
  // steps from the copy registers.
  mem_addr_t base;
  mem_addr_t base_next;
  logic      base_mismatch;

  rp_vote3 #(
      .WIDTH(MEM_ADDR_W)
  ) u_base_vote (
      .i_copy    (base_copy_r),
      .o_q       (base),
      .o_mismatch(base_mismatch)
  );

  logic start;
  logic stop;
  logic period;

  assign start  = sync_vote[SYNC_START];
  assign stop   = sync_vote[SYNC_STOP];
  assign period = sync_vote[SYNC_PERIOD];

  // II REGISTER
  // The voted II crosses the array from the configuration store, so it is registered as it
  // arrives. It changes only while the array is stopped.
  ii_t  ii_q;
  logic ii_mismatch;

  /* verilator lint_off PINCONNECTEMPTY */
  rp_tmr_reg #(
      .WIDTH(II_W)
  ) u_ii (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (i_ii),
      .o_q       (ii_q),
      .o_copy    (),
      .o_mismatch(ii_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // RUN BIT AND STEP COUNTER
  logic  run_q;
  logic  run_nxt;
  logic  run_mismatch;
  step_t step_q;
  step_t step_nxt;
  logic  step_mismatch;

  // The copies are left open here and probed by the upset testbenches.
  /* verilator lint_off PINCONNECTEMPTY */
  rp_tmr_reg #(
      .WIDTH(1)
  ) u_run (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (run_nxt),
      .o_q       (run_q),
      .o_copy    (),
      .o_mismatch(run_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH(STEP_W)
  ) u_step (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (step_nxt),
      .o_q       (step_q),
      .o_copy    (),
      .o_mismatch(step_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // STEP RULES
  typedef struct packed {
    logic  run;
    step_t step;
    logic  rd_en;
    step_t rd_step;
    logic  lockstep_err;
  } step_rule_t;

  function automatic logic last_step(input step_t step, input ii_t ii);
    return (ii_t'(step) + ii_t'(1)) >= ii;
  endfunction

  function automatic step_rule_t step_rule(input logic run, input step_t step,
                                           input logic [SYNCS-1:0] sync, input ii_t ii);
    step_rule_t rule;
    rule.run          = run;
    rule.step         = step + step_t'(1);
    rule.rd_en        = 1'b0;
    rule.rd_step      = step;
    rule.lockstep_err = 1'b0;

    if (run) begin
      if (sync != '0) begin
        rule.lockstep_err = (step != '0);
        rule.step         = step_t'(1);
        rule.run          = !sync[SYNC_STOP];
        rule.rd_en        = !sync[SYNC_STOP];
        rule.rd_step      = '0;
      end else begin
        // A wrap without a sync keeps counting and is reported as a lockstep error.
        rule.lockstep_err = (step == '0);
        if (last_step(step, ii)) begin
          rule.step = '0;
        end else begin
          rule.rd_en = 1'b1;
        end
      end
    end else if (sync[SYNC_START] && !sync[SYNC_STOP]) begin
      rule.run     = 1'b1;
      rule.step    = step_t'(1);
      rule.rd_en   = 1'b1;
      rule.rd_step = '0;
    end else begin
      rule.step = '0;
    end
    return rule;
  endfunction

  // STEP SEQUENCE
  step_rule_t issue;  // read fields are the step issued now, for the assertions

  assign issue          = step_rule(run_q, step_q, sync_vote, ii_q);
  assign run_nxt        = issue.run;
  assign step_nxt       = issue.step;
  assign o_lockstep_err = issue.lockstep_err;

  // READ AHEAD
  // The tile registers the SRAM codeword before decoding it, so the read of a step leaves one
  // cycle before its issue cycle. The step rules run again on the next counter state and on the
  // sync copies at the input, which the copy registers take at the end of this cycle. Their
  // disagreement is reported once, from the copy registers.
  logic       [      2:0][SYNCS-1:0] sync_in_copy;
  logic       [SYNCS-1:0]            sync_next;
  /* verilator lint_off UNUSEDSIGNAL */
  step_rule_t                        ahead;  // only the read is taken
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar k = 0; k < 3; k++) begin : g_in_copy
    assign sync_in_copy[k][SYNC_START]  = i_sync_start[k];
    assign sync_in_copy[k][SYNC_STOP]   = i_sync_stop[k];
    assign sync_in_copy[k][SYNC_PERIOD] = i_sync_period[k];
  end

  /* verilator lint_off PINCONNECTEMPTY */
  rp_vote3 #(
      .WIDTH(SYNCS)
  ) u_sync_next_vote (
      .i_copy    (sync_in_copy),
      .o_q       (sync_next),
      .o_mismatch()
  );

  rp_vote3 #(
      .WIDTH($bits(maint_t))
  ) u_maint_next_vote (
      .i_copy    (i_sync_maint),
      .o_q       (o_maint_next),
      .o_mismatch()
  );

  rp_vote3 #(
      .WIDTH(MEM_ADDR_W)
  ) u_base_next_vote (
      .i_copy    (i_sync_base),
      .o_q       (base_next),
      .o_mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign ahead   = step_rule(run_nxt, step_nxt, sync_next, ii_q);
  assign o_rd_en = ahead.rd_en;

  // BANK ADDRESS
  // The sum with the counter is formed ahead of the sync input, which only selects the input
  // base alone for step 0.
  mem_addr_t base_step;

  assign base_step = base + mem_addr_t'(step_nxt);
  assign o_rd_addr = (ahead.rd_step == '0) ? base_next : base_step;

  // OUTPUTS
  assign o_running = run_q || start;
  assign o_running_next = run_nxt || sync_next[SYNC_START];
  assign o_step = step_q;
  assign o_tmr_mismatch = sync_mismatch || maint_mismatch || base_mismatch || ii_mismatch ||
      run_mismatch || step_mismatch;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ii_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_q |-> (ii_q >= ii_t'(II_MIN)) && (ii_q <= ii_t'(II_MAX)));

  a_read_not_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue.rd_en |-> (ii_t'(issue.rd_step) + ii_t'(1)) < ii_q);

  a_slot_in_reserved_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_maint.slot && run_q && !(start || stop || period)) |-> last_step(
      step_q, ii_q
  ));

  a_read_when_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue.rd_en |-> o_running);

  a_start_reads_step0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (start && !stop) |-> issue.rd_en && (issue.rd_step == '0));

  a_read_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_en |=> issue.rd_en && issue.rd_step == $past(
      ahead.rd_step
  ));

  a_read_base_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_en && ahead.rd_step != '0) |-> o_rd_addr == base + mem_addr_t'(ahead.rd_step));

  // Step 0 and the steps after it read one bank program
  a_read_step0_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_en && ahead.rd_step == '0) |=> base == $past(
      base_next
  ));

  a_base_moves_with_sync :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_q && !$stable(
      base
  ) |-> sync_vote != '0);

  a_no_read_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rd_en |=> !issue.rd_en);

  // An issued step leaves the running counter one past it, and any other cycle leaves it at 0
  // or stopped, which ties the read fields of the rules to the counter fields.
  a_issue_advances :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue.rd_en |=> run_q && (step_q == $past(
      issue.rd_step
  ) + step_t'(1)));

  a_no_issue_rests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !issue.rd_en |=> !run_q || (step_q == '0));

  a_running_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_running_next |=> o_running);
`endif

endmodule
