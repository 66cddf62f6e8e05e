// One MAC tile of the static network: step control, memories, crossbar and lanes.
module rp_tile
  import rp_pkg::*;
  import rp_sched_pkg::*;
#(
    parameter int TILE_ID = 0,
    parameter int II_MIN  = II_MIN_DEFAULT
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic      [ DIRS-1:0] i_link_valid,
    input  link_t     [ DIRS-1:0] i_link_data,
    output logic      [ DIRS-1:0] o_link_valid,
    output link_t     [ DIRS-1:0] o_link_data,
    input  tmr_bit_t              i_sync_start,
    input  tmr_bit_t              i_sync_stop,
    input  tmr_bit_t              i_sync_period,
    input  maint_t    [      2:0] i_sync_maint,
    input  mem_addr_t [      2:0] i_sync_base,
    input  ii_t                   i_ii,
    input  mem_cmd_t  [      2:0] i_mem_cmd,
    input  logic      [MEM_W-1:0] i_mem_wdata,
    output logic                  o_mem_done,
    output logic                  o_mem_refused,
    output logic      [MEM_W-1:0] o_mem_code,
    output logic                  o_mem_wgt,
    output logic                  o_exec_ue,
    output logic                  o_exec_ce,
    output logic                  o_scrub_ce,
    output logic                  o_scrub_ue,
    output mem_addr_t             o_scrub_ue_addr,  // with o_scrub_ue
    output logic                  o_scrub_ue_mem,
    output logic                  o_stuck,
    output tmr_bit_t              o_maint_armed,
    output tmr_bit_t              o_mem_wait,
    output logic                  o_lockstep_err,
    output logic                  o_tmr_mismatch,
    output logic                  o_running,
    output step_t                 o_step
);

  // STEP CONTROL
  logic      rd_en;
  mem_addr_t rd_addr;
  maint_t    maint;
  maint_t    maint_next;
  logic      running_next;
  logic      ctrl_mismatch;

  rp_tile_ctrl #(
      .II_MIN(II_MIN)
  ) u_ctrl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_sync_start  (i_sync_start),
      .i_sync_stop   (i_sync_stop),
      .i_sync_period (i_sync_period),
      .i_sync_maint  (i_sync_maint),
      .i_sync_base   (i_sync_base),
      .i_ii          (i_ii),
      .o_rd_en       (rd_en),
      .o_rd_addr     (rd_addr),
      .o_maint       (maint),
      .o_maint_next  (maint_next),
      .o_running     (o_running),
      .o_running_next(running_next),
      .o_step        (o_step),
      .o_lockstep_err(o_lockstep_err),
      .o_tmr_mismatch(ctrl_mismatch)
  );

  // MEMORIES
  sched_ctrl_t step_ctrl;
  rq_coef_t    step_coef;
  wgt_word_t   step_wgt;
  logic        mem_mismatch;

  rp_tile_mem #(
      .TILE_ID(TILE_ID),
      .II_MIN (II_MIN)
  ) u_mem (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rd_en        (rd_en),
      .i_rd_addr      (rd_addr),
      .i_maint        (maint),
      .i_maint_next   (maint_next),
      .i_running      (o_running),
      .i_running_next (running_next),
      .i_mem_cmd      (i_mem_cmd),
      .i_mem_wdata    (i_mem_wdata),
      .o_ctrl         (step_ctrl),
      .o_coef         (step_coef),
      .o_wgt          (step_wgt),
      .o_exec_ue      (o_exec_ue),
      .o_exec_ce      (o_exec_ce),
      .o_mem_done     (o_mem_done),
      .o_mem_refused  (o_mem_refused),
      .o_mem_code     (o_mem_code),
      .o_mem_wgt      (o_mem_wgt),
      .o_scrub_ce     (o_scrub_ce),
      .o_scrub_ue     (o_scrub_ue),
      .o_scrub_ue_addr(o_scrub_ue_addr),
      .o_scrub_ue_mem (o_scrub_ue_mem),
      .o_stuck        (o_stuck),
      .o_maint_armed  (o_maint_armed),
      .o_mem_wait     (o_mem_wait),
      .o_tmr_mismatch (mem_mismatch)
  );

  // CROSSBAR
  link_t [DIRS-1:0] in_reg;
  link_t            cin;
  link_t            cout;

  rp_tile_switch u_switch (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_route_n   (step_ctrl.route_n),
      .i_route_e   (step_ctrl.route_e),
      .i_route_s   (step_ctrl.route_s),
      .i_route_w   (step_ctrl.route_w),
      .i_route_c   (step_ctrl.route_c),
      .i_link_valid(i_link_valid),
      .i_link_data (i_link_data),
      .i_cout      (cout),
      .o_in        (in_reg),
      .o_cin       (cin),
      .o_link_valid(o_link_valid),
      .o_link_data (o_link_data)
  );

  // LANES
  logic compute_mismatch;

  rp_tile_compute u_compute (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ctrl        (step_ctrl),
      .i_coef        (step_coef),
      .i_wgt         (step_wgt),
      .i_in          (in_reg),
      .i_cin         (cin),
      .o_cout        (cout),
      .o_tmr_mismatch(compute_mismatch)
  );

  // MISMATCH EVENT
  // The mismatch flags of the whole tile are ORed here, too deep to leave the tile unregistered.
  logic tmr_mismatch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tmr_mismatch_r <= 1'b0;
    end else begin
      tmr_mismatch_r <= ctrl_mismatch | mem_mismatch | compute_mismatch;
    end
  end

  assign o_tmr_mismatch = tmr_mismatch_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_idle_when_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_running && !$past(
      o_running
  ) && !$past(
      o_running, 2
  ) |-> step_ctrl == '0);
`endif

endmodule
