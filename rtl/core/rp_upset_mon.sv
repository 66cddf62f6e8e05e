// Triplicated saturating event counters and the sticky status bits.
module rp_upset_mon
  import rp_reg_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_missing,
    input  logic      i_dropped,
    input  logic      i_tag_error,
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
    input  reg_addr_t i_addr,
    output reg_data_t o_rdata,
    output logic      o_rhit,
    output logic      o_alarm,
    output logic      o_refused_sticky,
    output logic      o_stuck_sticky,
    output logic      o_tmr_mismatch
);

  typedef logic [COUNTER_W-1:0] count_t;

  localparam count_t COUNT_MAX = '1;
  localparam int CNT_IDX_W = $clog2(COUNTERS);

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
  logic [COUNTERS-1:0] event_in;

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
  end

  // verilator lint_off PINCONNECTEMPTY
  // Only the voted value of the counters and sticky bits is used.

  // COUNTERS
  count_t [COUNTERS-1:0] count;
  logic   [COUNTERS-1:0] count_mismatch;

  for (genvar k = 0; k < COUNTERS; k++) begin : g_cnt
    logic   count_en;
    count_t count_nxt;

    assign count_en  = event_in[k] & (count[k] != COUNT_MAX);
    assign count_nxt = count[k] + 1'b1;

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

  // verilator lint_on PINCONNECTEMPTY

  assign self_mismatch  = (|count_mismatch) | alarm_mismatch | refused_mismatch | stuck_mismatch;
  assign o_tmr_mismatch = self_mismatch;

  // READ MUX
  logic   [CNT_IDX_W-1:0] read_idx;
  count_t                 read_count;

  assign o_rhit = (i_addr >= ADDR_CNT_FIRST) && (i_addr <= ADDR_CNT_LAST);
  assign read_idx = i_addr[CNT_IDX_W:1];
  assign read_count = count[read_idx];
  assign o_rdata    = !o_rhit ? '0 : i_addr[0] ? read_count[COUNTER_W-1:REG_DATA_W] : read_count[REG_DATA_W-1:0];

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar k = 0; k < COUNTERS; k++) begin : g_sva
    a_count_saturates :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !count_mismatch[k] && count[k] == COUNT_MAX |=> count[k] == COUNT_MAX);

    a_count_steps_by_one :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !count_mismatch[k] && event_in[k] && count[k] != COUNT_MAX |=> count[k] == $past(
        count[k]
    ) + 1'b1);
  end

  a_alarm_set_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alarm_set |=> o_alarm);

  a_refused_set_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_refused_set |=> o_refused_sticky);
`endif

endmodule
