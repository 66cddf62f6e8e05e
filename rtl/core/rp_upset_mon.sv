// Triplicated saturating event counters and the sticky status bits.
module rp_upset_mon
  import rp_reg_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_soft_reset,
    input  logic      i_missing,
    input  logic      i_dropped,
    input  logic      i_tag_error,
    input  logic      i_displaced,
    input  logic      i_selftest_pass,
    input  logic      i_selftest_fail,
    input  logic      i_lockstep_err,
    input  logic      i_control_upset,
    input  logic      i_config_upset,
    input  logic      i_ecc_corrected,
    input  logic      i_ecc_uncorrected,
    input  logic      i_alarm_set,
    input  logic      i_alarm_clr,
    input  logic      i_refused_set,
    input  logic      i_refused_clr,
    input  logic      i_stuck_set,
    input  logic      i_stuck_clr,
    input  logic      i_selftest_refused_set,
    input  logic      i_selftest_refused_clr,
    input  logic      i_rd,
    input  reg_addr_t i_addr,
    output reg_data_t o_rdata,  // cycle after i_addr
    output logic      o_rhit,   // cycle after i_addr
    output logic      o_alarm,
    output logic      o_refused_sticky,
    output logic      o_stuck_sticky,
    output logic      o_selftest_refused_sticky,
    output logic      o_tmr_mismatch
);

  typedef logic [COUNTER_W-1:0] count_t;

  localparam count_t COUNT_MAX = '1;
  localparam int CNT_SELFTEST_PASS = COUNTERS;
  localparam int CNT_SELFTEST_FAIL = COUNTERS + 1;
  localparam int CNT_DISPLACED = COUNTERS + 2;
  localparam int ALL_COUNTERS = COUNTERS + 3;
  localparam int CNT_IDX_W = $clog2(ALL_COUNTERS);
  localparam int BASE_IDX_W = $clog2(COUNTERS);

  typedef logic [CNT_IDX_W-1:0] cnt_idx_t;

  // Counters of the frame path, cleared by a soft reset
  localparam logic [ALL_COUNTERS-1:0] FRAME_PATH = ALL_COUNTERS'(
      (1 << CNT_MISSING) | (1 << CNT_DROPPED) | (1 << CNT_TAG_ERRORS) |
      (1 << CNT_SELFTEST_PASS) | (1 << CNT_SELFTEST_FAIL) | (1 << CNT_DISPLACED));

  // OWN MISMATCH
  // The monitor's own disagreement is counted one cycle late as a control upset, because
  // feeding it back unregistered would close a loop through the counter enable.
  logic self_mismatch;
  logic self_mismatch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      self_mismatch_r <= 1'b0;
    end else begin
      self_mismatch_r <= self_mismatch;
    end
  end

  // EVENTS
  logic [ALL_COUNTERS-1:0] event_in;

  always_comb begin
    event_in                      = '0;
    event_in[CNT_MISSING]         = i_missing;
    event_in[CNT_DROPPED]         = i_dropped;
    event_in[CNT_TAG_ERRORS]      = i_tag_error;
    event_in[CNT_LOCKSTEP_ERRORS] = i_lockstep_err;
    event_in[CNT_CONTROL_UPSETS]  = i_control_upset | self_mismatch_r;
    event_in[CNT_CONFIG_UPSETS]   = i_config_upset;
    event_in[CNT_ECC_CORRECTED]   = i_ecc_corrected;
    event_in[CNT_ECC_UNCORRECTED] = i_ecc_uncorrected;
    event_in[CNT_SELFTEST_PASS]   = i_selftest_pass;
    event_in[CNT_SELFTEST_FAIL]   = i_selftest_fail;
    event_in[CNT_DISPLACED]       = i_displaced;
  end

  // verilator lint_off PINCONNECTEMPTY
  // Only the voted value of the counters and sticky bits is used.

  // COUNTERS
  count_t [ALL_COUNTERS-1:0] count;
  logic   [ALL_COUNTERS-1:0] count_mismatch;

  for (genvar k = 0; k < ALL_COUNTERS; k++) begin : g_cnt
    logic   clear;
    logic   count_en;
    count_t count_nxt;

    assign clear     = i_soft_reset & FRAME_PATH[k];
    assign count_en  = clear | (event_in[k] & (count[k] != COUNT_MAX));
    assign count_nxt = clear ? '0 : count[k] + 1'b1;

    rp_tmr_reg #(
        .WIDTH      (COUNTER_W),
        .RESET_VALUE('0)
    ) u_count (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_en      (count_en),
        .i_d       (count_nxt),
        .o_q       (count[k]),
        .o_copy    (),
        .o_mismatch(count_mismatch[k])
    );
  end

  // STICKY BITS
  // Set wins over clear when both arrive in one cycle, so an event is never lost to a clear.
  logic alarm_mismatch;
  logic refused_mismatch;
  logic stuck_mismatch;
  logic selftest_refused_mismatch;

  rp_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_alarm (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (i_alarm_set | i_alarm_clr),
      .i_d       (i_alarm_set),
      .o_q       (o_alarm),
      .o_copy    (),
      .o_mismatch(alarm_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_refused (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (i_refused_set | i_refused_clr),
      .i_d       (i_refused_set),
      .o_q       (o_refused_sticky),
      .o_copy    (),
      .o_mismatch(refused_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_stuck (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (i_stuck_set | i_stuck_clr),
      .i_d       (i_stuck_set),
      .o_q       (o_stuck_sticky),
      .o_copy    (),
      .o_mismatch(stuck_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_selftest_refused (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (i_selftest_refused_set | i_selftest_refused_clr),
      .i_d       (i_selftest_refused_set),
      .o_q       (o_selftest_refused_sticky),
      .o_copy    (),
      .o_mismatch(selftest_refused_mismatch)
  );

  // READ DECODE
  logic     in_base;
  logic     in_frame_path;
  cnt_idx_t read_idx;
  count_t   read_count;
  logic     read_high;
  logic     rhit;

  assign in_base       = (i_addr >= ADDR_CNT_FIRST) && (i_addr <= ADDR_CNT_LAST);
  assign in_frame_path = (i_addr >= ADDR_CNT_SELFTEST_PASS) && (i_addr <= ADDR_CNT_DISPLACED + 1);
  assign read_high     = i_addr[0];

  always_comb begin
    read_idx = cnt_idx_t'(i_addr[BASE_IDX_W:1]);
    if (in_frame_path) read_idx = cnt_idx_t'(CNT_SELFTEST_PASS) + cnt_idx_t'(i_addr[2:1]);
  end

  assign read_count = count[read_idx];
  assign rhit       = in_base | in_frame_path;

  // HIGH-BYTE SNAPSHOT
  // A low-byte read keeps the high byte of the same count for the high-byte read that follows.
  typedef struct packed {
    logic      valid;
    cnt_idx_t  idx;
    reg_data_t high;
  } snapshot_t;

  snapshot_t snapshot;
  snapshot_t snapshot_nxt;
  logic      snapshot_en;
  logic      snapshot_mismatch;
  logic      snapshot_hit;

  assign snapshot_en = i_soft_reset | (i_rd & rhit & ~read_high);

  always_comb begin
    snapshot_nxt = '0;
    if (!i_soft_reset) begin
      snapshot_nxt.valid = 1'b1;
      snapshot_nxt.idx   = read_idx;
      snapshot_nxt.high  = read_count[COUNTER_W-1:REG_DATA_W];
    end
  end

  rp_tmr_reg #(
      .WIDTH      ($bits(snapshot_t)),
      .RESET_VALUE('0)
  ) u_snapshot (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (snapshot_en),
      .i_d       (snapshot_nxt),
      .o_q       (snapshot),
      .o_copy    (),
      .o_mismatch(snapshot_mismatch)
  );

  // verilator lint_on PINCONNECTEMPTY

  assign self_mismatch = (|count_mismatch) | alarm_mismatch | refused_mismatch | stuck_mismatch |
      selftest_refused_mismatch | snapshot_mismatch;
  assign o_tmr_mismatch = self_mismatch;

  // READ MUX
  // The answer is registered in the edge that takes the snapshot of a low-byte read, so the
  // two bytes come from the same count. The register file takes it one cycle later, and no
  // address input reaches an output through logic. Read data and hit are single flops,
  // loaded every cycle, so an upset changes at most one answer.
  reg_data_t rdata;
  reg_data_t rdata_r;
  logic      rhit_r;

  assign snapshot_hit = snapshot.valid & (snapshot.idx == read_idx);

  always_comb begin
    rdata = '0;
    if (rhit) begin
      if (!read_high) begin
        rdata = read_count[REG_DATA_W-1:0];
      end else if (snapshot_hit) begin
        rdata = snapshot.high;
      end else begin
        rdata = read_count[COUNTER_W-1:REG_DATA_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
      rhit_r  <= 1'b0;
    end else begin
      rdata_r <= rdata;
      rhit_r  <= rhit;
    end
  end

  assign o_rdata = rdata_r;
  assign o_rhit  = rhit_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar k = 0; k < ALL_COUNTERS; k++) begin : g_sva
    a_count_saturates :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !count_mismatch[k] && count[k] == COUNT_MAX && !g_cnt[k].clear |=> count[k] == COUNT_MAX);

    a_count_steps_by_one :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !count_mismatch[k] && event_in[k] && count[k] != COUNT_MAX && !g_cnt[k].clear
        |=> count[k] == $past(
        count[k]
    ) + 1'b1);
  end

  a_soft_reset_clears_frame_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_soft_reset |=> (count[CNT_MISSING] == '0) && (count[CNT_DISPLACED] == '0));

  a_alarm_set_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alarm_set |=> o_alarm);

  a_refused_set_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_refused_set |=> o_refused_sticky);
`endif

endmodule
