// Formal harness of the path from the front-end port to the uplink against shadow tokens.
module rp_formal_seq
  import rp_pkg::*;
#(
    parameter int II_MIN       = 8,
    parameter int II           = 8,
    parameter int UPSET_W      = 10,
    parameter int LAT_W        = 7,
    parameter int PHASE_UPSETS = 3 * II_W  // upset_sel 1 to 21 hit the phase counter copies
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_soft_reset,
    input logic      [         FE_W-1:0] i_fe_cells,
    input logic                          i_fe_strobe,
    input tag_t                          i_fe_tag,
    input logic                          i_golden_take,
    input logic      [         FE_W-1:0] i_golden_word,
    input cfg_t                          i_cfg,
    input bank_cfg_t                     i_net,  // settings of bank 0, the active bank
    input logic                          i_reg_wr,
    input link_cfg_t [     IN_LINKS-1:0] i_link_cfg,
    input tmr_bit_t                      i_mem_req,
    input tmr_bit_t                      i_maint_armed,
    input logic                          i_alarm,
    input logic                          i_track,
    input logic      [      UPSET_W-1:0] upset_sel
);

  // DESIGN
  seq_state_e                   state;
  logic                         expect_strobe;
  logic                         strobe;
  logic                         accept;
  tag_t                         accept_tag;
  logic                         tag_gap;
  logic                         inframe;
  logic                         golden_slot;
  logic                         tok_rd;
  token_t                       token;
  logic          [         1:0] eg_cap;
  logic                         frame_valid;
  latent_frame_t                frame;
  logic          [UPLINK_W-1:0] up_data;
  logic                         up_valid;
  logic                         up_first;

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
      .i_link_cfg    ({i_link_cfg, i_link_cfg}),
      .i_bank        (1'b0),
      .o_strobe      (strobe),
      .o_accept      (accept),
      .o_tag         (accept_tag),
      .o_tag_gap     (tag_gap),
      .o_missing     (),
      .o_inframe     (inframe),
      .o_dropped     (),
      .o_golden_slot (golden_slot),
      .o_displaced   (),
      .i_golden_word (i_golden_word),
      .o_edge_valid  (),
      .o_edge_data   (),
      .o_far_valid   (),
      .o_far_data    (),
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
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_soft_reset   (i_soft_reset),
      .i_cfg          (i_cfg),
      .i_bank_cfg     ({i_net, i_net}),
      .i_bank         (1'b0),
      .i_base         ('0),
      .i_bank_fits    (1'b1),
      .i_reg_wr       (i_reg_wr),
      .i_strobe       (strobe),
      .i_accept       (accept),
      .i_tag          (accept_tag),
      .i_tag_gap      (tag_gap),
      .i_selftest     (golden_slot),
      .i_inframe      (inframe),
      .i_alarm        (i_alarm),
      .i_mem_req      (i_mem_req),
      .i_maint_armed  (i_maint_armed),
      .o_state        (state),
      .o_expect       (expect_strobe),
      .o_sync_start   (),
      .o_sync_stop    (),
      .o_sync_period  (),
      .o_sync_maint   (),
      .o_sync_base    (),
      .o_eg_cap       (eg_cap),
      .o_tok_rd       (tok_rd),
      .o_token        (token),
      .o_mem_allow    (),
      .o_period_start (),
      .o_start        (),
      .o_tiles_stop   (),
      .o_scrub_advance(),
      .o_tmr_mismatch ()
  );

  rp_egress u_egress (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_soft_reset  (i_soft_reset),
      .i_egress_valid('0),
      .i_egress_data ('0),
      .i_eg_cap      (eg_cap),
      .i_tok_rd      (tok_rd),
      .i_token       (token),
      .o_frame_valid (frame_valid),
      .o_frame       (frame),
      .o_tmr_mismatch()
  );

  rp_uplink_fmt u_uplink_fmt (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_soft_reset (i_soft_reset),
      .i_frame_valid(frame_valid),
      .i_frame      (frame),
      .o_up_data    (up_data),
      .o_up_valid   (up_valid),
      .o_up_first   (up_first),
      .o_tmr_mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ENVIRONMENT
  logic first_r = 1'b1;
  logic upset_seen_r = 1'b0;
  logic configuring;
  cfg_t cfg_past_r;
  bank_cfg_t net_past_r;
  logic reg_wr_past_r;
  link_cfg_t [IN_LINKS-1:0] link_cfg_past_r;

  assign configuring = (state == SEQ_INIT) || (state == SEQ_CONFIG);

  always_ff @(posedge i_clk) begin
    first_r      <= 1'b0;
    cfg_past_r   <= i_cfg;
    net_past_r   <= i_net;
    reg_wr_past_r <= i_reg_wr;
    link_cfg_past_r <= i_link_cfg;
    upset_seen_r <= upset_seen_r || (upset_sel != '0);
  end

  // The configuration store takes a write in the cycle after the register write and refuses
  // datapath writes outside CONFIG.
  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    assume (i_cfg.ii == ii_t'(II));
    if (!first_r && (i_net != net_past_r)) begin
      assume (reg_wr_past_r);
    end
    if (!first_r && !configuring) begin
      assume (i_net.egress_periods == net_past_r.egress_periods);
      assume (i_net.egress_step == net_past_r.egress_step);
      assume (i_link_cfg == link_cfg_past_r);
    end
    if (upset_seen_r) begin
      assume (upset_sel == '0);
    end
`ifdef RP_COVER_QUIET_INIT
    // The cover solver does not get through the zeroing walk after reset with resets and
    // upsets free, so covers see no reset, soft reset or upset in it.
    if (!first_r && (state == SEQ_INIT)) begin
      assume (i_rst_n && !i_soft_reset && (upset_sel == '0));
    end
`endif
  end

  // SHADOW TOKENS
  // Every accepted frame gets a shadow entry with its tag and age in cycles. A valid read must
  // find its entry at exactly the frame latency and clears it, and no entry may outlive that
  // latency. This rules out loss, duplication and reordering together. The front end presents
  // an accepted frame a cycle after its classification, so the entry starts at age 2.
  typedef logic [TOKEN_IDX_W-1:0] token_idx_t;

  logic       [ LAT_W-1:0]            latency;
  logic                               counting;
  logic                               running;  // tiles run until a configure request
  logic                               read_valid;
  token_idx_t                         read_idx;
  token_idx_t                         write_idx;
  tag_t                               own_tag;
  tag_t                               pin_tag_r;
  logic                               pin_strobe_r;
  tag_t                               pin_tag_2r;
  logic                               pin_strobe_2r;
  logic       [TOKENS-1:0]            shadow_valid_r;
  logic       [TOKENS-1:0][LAT_W-1:0] shadow_age_r;
  tag_t       [TOKENS-1:0]            shadow_tag_r;
  logic       [ LAT_W-1:0]            capture;

  assign capture    = LAT_W'(II) * LAT_W'(i_net.egress_periods) + LAT_W'(i_net.egress_step) +
                      LAT_W'(START_LAT - 1);
  assign latency = capture + LAT_W'(1 + ALARM_LAT);
  assign counting = (state == SEQ_RUN) || (state == SEQ_DRAIN) || (state == SEQ_STOPPING);
  assign running = (state == SEQ_RUN) || (state == SEQ_DRAIN);
  assign read_valid = tok_rd && token.valid && !i_soft_reset;
  assign read_idx = u_sequencer.read_idx;
  assign write_idx = u_sequencer.period;
  assign own_tag = pin_strobe_2r ? pin_tag_2r : accept_tag;  // golden slot without a strobe

  always_ff @(posedge i_clk) begin
    pin_tag_r     <= i_fe_tag;
    pin_strobe_r  <= i_fe_strobe;
    pin_tag_2r    <= pin_tag_r;
    pin_strobe_2r <= pin_strobe_r;
    if (!i_rst_n || i_soft_reset) begin
      shadow_valid_r <= '0;
    end else begin
      for (int i = 0; i < TOKENS; i++) begin
        shadow_age_r[i] <= shadow_age_r[i] + 1'b1;
      end
      if (read_valid) begin
        shadow_valid_r[read_idx] <= 1'b0;
      end
      if (strobe && (state == SEQ_ARMED)) begin
        shadow_valid_r <= '0;
      end
      if (accept) begin
        shadow_valid_r[write_idx] <= 1'b1;
        shadow_age_r[write_idx]   <= LAT_W'(2);
        shadow_tag_r[write_idx]   <= own_tag;
      end
    end
  end

  // CORNER CASES
  // A strobe one cycle early is classified in the last phase of the period. The masks keep
  // the frames that were in flight when the early strobe or the phase upset came.
  logic              early;
  logic              phase_upset;
  logic [TOKENS-1:0] early_mask_r;
  logic [TOKENS-1:0] phase_upset_mask_r;

  assign early       = strobe && !i_soft_reset && (state == SEQ_RUN) &&
                       (u_sequencer.phase == ii_t'(II - 1));
  assign phase_upset = (upset_sel != '0) && (upset_sel <= UPSET_W'(PHASE_UPSETS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      early_mask_r       <= '0;
      phase_upset_mask_r <= '0;
    end else begin
      if (early) early_mask_r <= early_mask_r | shadow_valid_r;
      if (phase_upset) phase_upset_mask_r <= phase_upset_mask_r | shadow_valid_r;
    end
  end

  // ASSERTIONS
  always_comb begin
    if (i_rst_n) begin
      if (read_valid) begin
        assert (shadow_valid_r[read_idx]);
        assert (shadow_age_r[read_idx] == latency);
        assert (token.tag == shadow_tag_r[read_idx]);
      end
      for (int i = 0; i < TOKENS; i++) begin
        if (shadow_valid_r[i] && !i_soft_reset) begin
          assert (shadow_age_r[i] <= latency);
          if (running && (shadow_age_r[i] == capture)) begin
            assert (eg_cap[0]);
          end
          if (running && (shadow_age_r[i] == capture + 1'b1)) begin
            assert (eg_cap[1]);
          end
          if (shadow_age_r[i] == latency) begin
            assert (read_valid && (read_idx == token_idx_t'(i)));
          end
        end
      end
    end
  end

  // FRAME REGISTER
  // The egress presents every valid read, and only those, in the next cycle with its tag.
  logic frame_due_r;
  tag_t frame_tag_r;

  always_ff @(posedge i_clk) begin
    frame_due_r <= i_rst_n && read_valid;
    frame_tag_r <= shadow_tag_r[read_idx];
  end

  always_comb begin
    if (i_rst_n) begin
      assert (frame_valid == frame_due_r);
      if (frame_valid) begin
        assert (frame.tag == frame_tag_r);
      end
    end
  end

  // UPLINK HEADER
  // A frame presented in a soft-reset cycle is dropped by the uplink.
  logic header_due_r;
  tag_t header_tag_r;

  always_ff @(posedge i_clk) begin
    header_due_r <= i_rst_n && frame_valid && !i_soft_reset;
    header_tag_r <= frame.tag;
  end

  always_comb begin
    if (i_rst_n) begin
      assert (up_first == header_due_r);
      if (up_first) begin
        assert (up_valid);
        assert (up_data[31:16] == {8'hA5, header_tag_r});
      end
      if (frame_valid) begin
        assert (u_uplink_fmt.count_r == '0);
      end
    end
  end

  // The sequencer state agrees with the shadow. These are consequences of the checks above and
  // are stated for the induction. Phase and period are taken as slices of the age, which is
  // right for II 8 only.
  always_comb begin
    if (i_rst_n) begin
      if (!configuring) begin
        assert (u_sequencer.phase < ii_t'(II));
        assert (i_net.egress_periods <= 3'(EGRESS_PERIODS_MAX));
        assert (32'(i_net.egress_step) + 3 <= II);
      end
      if (running) begin
        assert (u_sequencer.run_flags[0]);
      end
      assert (expect_strobe == ((state == SEQ_RUN) && (u_sequencer.phase == '0)));
      if (accept) begin
        assert (counting && (u_sequencer.phase == ii_t'(1)));
      end
      for (int i = 0; i < TOKENS; i++) begin
        assert (u_sequencer.tokens[i].valid == shadow_valid_r[i]);
        if (shadow_valid_r[i]) begin
          assert (u_sequencer.tokens[i].tag == shadow_tag_r[i]);
          assert (counting);
          assert (shadow_age_r[i] != '0);
          assert (u_sequencer.phase == ii_t'(shadow_age_r[i][2:0]));
          assert (u_sequencer.period == token_idx_t'(i) + shadow_age_r[i][5:3]);
          assert (u_sequencer.elapsed >= shadow_age_r[i][5:3]);
          if (running && (u_sequencer.phase != '0) && (shadow_age_r[i] >= LAT_W'(II))) begin
            assert (u_sequencer.run_flags[1]);
          end
          if (running && (u_sequencer.phase == '0) && (shadow_age_r[i] >= LAT_W'(2 * II))) begin
            assert (u_sequencer.run_flags[1]);
          end
        end
      end
    end
  end

  // COVER
  always_comb begin
    cover (i_rst_n && read_valid && phase_upset_mask_r[read_idx]);
    cover (i_rst_n && read_valid && early_mask_r[read_idx]);
  end

endmodule
