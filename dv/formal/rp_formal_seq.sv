// Formal harness of the front-end port and sequencer: every accepted frame is read once, on time.
module rp_formal_seq
  import rp_pkg::*;
#(
    parameter int II_MIN   = 8,
    parameter int II       = 8,
    parameter int UPSET_W  = 10,
    parameter int LAT_W    = 7,
    parameter int PHASE_UPSETS = 3 * II_W  // upset_sel 1 to 21 hit the phase counter copies
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_soft_reset,
    input logic [      FE_W-1:0] i_fe_cells,
    input logic                  i_fe_strobe,
    input tag_t                  i_fe_tag,
    input logic                  i_golden_take,
    input logic [      FE_W-1:0] i_golden_word,
    input cfg_t                  i_cfg,
    input logic                  i_init_done,
    input logic                  i_alarm,
    input logic                  i_track,
    input logic [   UPSET_W-1:0] upset_sel
);

  // DESIGN
  seq_state_e state;
  logic       expect_strobe;
  logic       accept;
  tag_t       accept_tag;
  logic       tag_gap;
  logic       missing;
  logic       offphase;
  logic       inframe;
  logic       golden_slot;
  logic       tok_rd;
  token_t     token;

  /* verilator lint_off PINCONNECTEMPTY */
  rp_fe_port u_fe_port (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_soft_reset  (i_soft_reset),
      .i_fe_cells    (i_fe_cells),
      .i_fe_strobe   (i_fe_strobe),
      .i_fe_tag      (i_fe_tag),
      .i_state       (state),
      .i_expect      (expect_strobe),
      .i_golden_take (i_golden_take),
      .o_accept      (accept),
      .o_tag         (accept_tag),
      .o_tag_gap     (tag_gap),
      .o_missing     (missing),
      .o_offphase    (offphase),
      .o_inframe     (inframe),
      .o_dropped     (),
      .o_golden_slot (golden_slot),
      .o_displaced   (),
      .o_golden_rd   (),
      .o_golden_idx  (),
      .i_golden_word (i_golden_word),
      .o_edge_valid  (),
      .o_edge_data   (),
      .o_raw_valid   (),
      .o_raw_word    (),
      .o_raw_idx     (),
      .i_gain_we     (1'b0),
      .i_gain_rd     (1'b0),
      .i_gain_idx    ('0),
      .i_gain_wdata  ('0),
      .o_gain_rdone  (),
      .o_gain_rdata  (),
      .o_gain_ce     (),
      .o_gain_ue     (),
      .o_tmr_mismatch()
  );

  rp_sequencer #(
      .II_MIN(II_MIN)
  ) u_sequencer (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_soft_reset  (i_soft_reset),
      .i_cfg         (i_cfg),
      .i_init_done   (i_init_done),
      .i_accept      (accept),
      .i_tag         (accept_tag),
      .i_tag_gap     (tag_gap),
      .i_selftest    (golden_slot),
      .i_missing     (missing),
      .i_offphase    (offphase),
      .i_inframe     (inframe),
      .i_alarm       (i_alarm),
      .o_state       (state),
      .o_expect      (expect_strobe),
      .o_sync_start  (),
      .o_sync_stop   (),
      .o_sync_period (),
      .o_eg_cap      (),
      .o_tok_rd      (tok_rd),
      .o_token       (token),
      .o_mem_allow   (),
      .o_tmr_mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ENVIRONMENT
  logic first_r = 1'b1;
  logic upset_seen_r = 1'b0;
  logic configuring;
  cfg_t cfg_past_r;

  assign configuring = (state == SEQ_INIT) || (state == SEQ_CONFIG);

  always_ff @(posedge i_clk) begin
    first_r      <= 1'b0;
    cfg_past_r   <= i_cfg;
    upset_seen_r <= upset_seen_r || (upset_sel != '0);
  end

  // The configuration store refuses datapath writes outside CONFIG.
  always_comb begin
    assume (i_rst_n == !first_r);
    assume (i_cfg.ii == ii_t'(II));
    if (!first_r && !configuring) begin
      assume (i_cfg.egress_periods == cfg_past_r.egress_periods);
      assume (i_cfg.egress_step == cfg_past_r.egress_step);
    end
    if (upset_seen_r || !i_rst_n) begin
      assume (upset_sel == '0);
    end
  end

  // TRACKED CYCLE
  // One cycle is picked freely. What was accepted in it decides the token read exactly one
  // frame latency later, which rules out loss, duplication and reordering together.
  logic [LAT_W-1:0] latency;
  logic [LAT_W-1:0] latency_r = '0;
  logic [LAT_W-1:0] due_r = '0;
  logic [LAT_W-1:0] uptime_r = '0;
  logic             picked_r = 1'b0;
  logic             tracking_r = 1'b0;
  logic             accepted_r = 1'b0;
  logic             cancelled_r = 1'b0;
  tag_t             tag_r = '0;
  tag_t             pin_tag_r = '0;
  logic             pin_strobe_r = 1'b0;
  logic             pick;
  logic             cancel;
  tag_t             own_tag;

  assign latency = LAT_W'(II) * LAT_W'(i_cfg.egress_periods) + LAT_W'(i_cfg.egress_step) +
                   LAT_W'(START_LAT + ALARM_LAT);
  assign pick    = i_track && !picked_r && i_rst_n;
  assign own_tag = pin_strobe_r ? pin_tag_r : accept_tag;  // golden slot without a strobe

  // A soft reset drops the frames in flight. With nothing accepted, the check is void once
  // the configuration changes, because a later frame may then be due in the same cycle.
  assign cancel = i_soft_reset || (!accepted_r && (latency != latency_r));

  always_ff @(posedge i_clk) begin
    pin_tag_r    <= i_fe_tag;
    pin_strobe_r <= i_fe_strobe;
    if (!i_rst_n) begin
      uptime_r <= '0;
    end else if (uptime_r != '1) begin
      uptime_r <= uptime_r + 1'b1;
    end

    if (pick) begin
      picked_r    <= 1'b1;
      tracking_r  <= 1'b1;
      accepted_r  <= accept;
      tag_r       <= own_tag;
      latency_r   <= latency;
      due_r       <= latency - 1'b1;
      cancelled_r <= i_soft_reset;
    end else if (tracking_r) begin
      due_r       <= due_r - 1'b1;
      cancelled_r <= cancelled_r || cancel;
      if (due_r == '0) begin
        tracking_r <= 1'b0;
      end
    end
  end

  // CORNER CASES
  logic [LAT_W-1:0] since_expect_r = '0;
  logic             early;
  logic             early_seen_r = 1'b0;
  logic             phase_upset_seen_r = 1'b0;

  assign early = offphase && (since_expect_r == LAT_W'(II - 2));

  always_ff @(posedge i_clk) begin
    since_expect_r <= expect_strobe ? '0 : since_expect_r + 1'b1;
    if (pick) begin
      early_seen_r       <= 1'b0;
      phase_upset_seen_r <= 1'b0;
    end else if (tracking_r) begin
      early_seen_r       <= early_seen_r || early;
      phase_upset_seen_r <= phase_upset_seen_r ||
                            ((upset_sel != '0) && (upset_sel <= UPSET_W'(PHASE_UPSETS)));
    end
  end

  // ASSERTIONS
  logic read_due;
  logic read_valid;

  assign read_due   = tracking_r && (due_r == '0);
  assign read_valid = tok_rd && token.valid;

  always_comb begin
    if (read_due && !cancelled_r && !cancel) begin
      assert (read_valid == accepted_r);
      if (accepted_r) begin
        assert (token.tag == tag_r);
      end
    end
    if (i_rst_n && read_valid) begin
      assert (uptime_r > latency);
    end
  end

  // COVER
  always_comb begin
    cover (read_due && accepted_r && !cancelled_r && read_valid && phase_upset_seen_r);
    cover (read_due && accepted_r && !cancelled_r && read_valid && early_seen_r);
  end

endmodule
