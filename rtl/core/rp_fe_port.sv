// Front-end input port with frame alignment and the gain and mask stage.
module rp_fe_port
  import rp_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_soft_reset,
    input  logic       [       FE_W-1:0]               i_fe_cells,
    input  logic                                       i_fe_strobe,
    input  tag_t                                       i_fe_tag,
    input  seq_state_e                                 i_state,
    input  logic                                       i_expect,
    input  logic                                       i_golden_take,
    input  link_cfg_t  [            1:0][IN_LINKS-1:0] i_link_cfg,
    input  logic                                       i_bank,
    output logic                                       o_strobe,
    output logic                                       o_accept,
    output tag_t                                       o_tag,
    output logic                                       o_tag_gap,
    output logic                                       o_missing,
    output logic                                       o_inframe,
    output logic                                       o_dropped,
    output logic                                       o_golden_slot,
    output logic                                       o_displaced,
    input  logic       [       FE_W-1:0]               i_golden_word,
    output logic       [ NEAR_LINKS-1:0]               o_edge_valid,
    output link_t      [ NEAR_LINKS-1:0]               o_edge_data,
    output logic       [  FAR_LINKS-1:0]               o_far_valid,
    output link_t      [  FAR_LINKS-1:0]               o_far_data,
    output logic                                       o_raw_valid,
    output logic       [       FE_W-1:0]               o_raw_word,
    output logic       [            1:0]               o_raw_idx,
    input  logic                                       i_gain_we,
    input  logic                                       i_gain_rd,
    input  logic       [            1:0]               i_gain_idx,
    input  logic       [GAIN_WORD_W-1:0]               i_gain_wdata,
    output logic                                       o_gain_rdone,
    output logic       [GAIN_WORD_W-1:0]               o_gain_rdata,
    output logic                                       o_gain_ce,
    output logic                                       o_gain_ue,
    output logic                                       o_tmr_mismatch
);

  localparam int WORD_IDX_W = 2;
  localparam int INFRAME_W = 2;
  localparam logic [INFRAME_W-1:0] INFRAME_CYCLES = 2'd3;
  localparam int RAW_ACT_W = CELL_W + GAIN_W;
  localparam logic [RAW_ACT_W-1:0] ROUND_HALF = RAW_ACT_W'(1 << (GAIN_FRAC - 1));

  typedef logic [WORD_IDX_W-1:0] word_idx_t;

  typedef struct packed {
    logic accept;
    logic tag_gap;
    logic missing;
    logic inframe;
    logic dropped;
    logic golden;
    logic displaced;
  } frame_event_t;

  // verilator lint_off PINCONNECTEMPTY
  // Only the voted value of the triplicated registers is used.

  // INPUT REGISTERS
  logic [FE_W-1:0] cells_r;
  tag_t            tag_r;
  logic            strobe_q;
  logic            strobe;
  logic            strobe_mismatch;

  always_ff @(posedge i_clk) begin
    cells_r <= i_fe_cells;
    tag_r   <= i_fe_tag;
  end

  rp_tmr_reg #(
      .WIDTH(1)
  ) u_strobe (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (i_fe_strobe),
      .o_q       (strobe_q),
      .o_copy    (),
      .o_mismatch(strobe_mismatch)
  );

  // FRAME ALIGNMENT
  tag_t                 prev_tag;
  tag_t                 next_tag;
  logic                 prev_tag_mismatch;
  logic [INFRAME_W-1:0] inframe_cnt;
  logic [INFRAME_W-1:0] inframe_cnt_nxt;
  logic                 inframe_mismatch;
  logic                 inframe_open;
  logic                 accept;
  logic                 run_state;
  logic                 live;
  logic                 golden_slot;
  logic                 strobe_accept;

  // Nothing is classified in the soft-reset cycle, so the strobe sampled then is lost uncounted.
  assign live         = ~i_soft_reset;
  assign strobe       = strobe_q & live;

  assign run_state    = (i_state == SEQ_RUN);
  assign inframe_open = (inframe_cnt != '0);
  assign accept       = strobe_accept | golden_slot;
  assign next_tag     = prev_tag + 1'b1;

  // The sequencer starts and drains on the sampled strobe and applies the soft reset itself.
  assign o_strobe     = strobe_q;

  // A displaced strobe moves the tag on as an accepted one would.
  rp_tmr_reg #(
      .WIDTH(TAG_W)
  ) u_prev_tag (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (strobe_accept | i_soft_reset),
      .i_d       (i_soft_reset ? '0 : tag_r),
      .o_q       (prev_tag),
      .o_copy    (),
      .o_mismatch(prev_tag_mismatch)
  );

  // FRAME EVENTS
  // The classification leaves a register, so the sequencer and the counters take it one
  // cycle after the strobe is classified. By then the previous tag holds the tag of the
  // frame, less one for a golden frame in an empty slot.
  frame_event_t frame_event_nxt;
  frame_event_t frame_event;
  logic         frame_event_mismatch;

  assign frame_event_nxt.accept    = accept;
  assign frame_event_nxt.tag_gap   = strobe_accept & run_state & (tag_r != next_tag);
  assign frame_event_nxt.missing   = live & i_expect & ~strobe;
  assign frame_event_nxt.inframe   = strobe & inframe_open;
  assign frame_event_nxt.dropped   = strobe & ~accept;
  assign frame_event_nxt.golden    = golden_slot;
  assign frame_event_nxt.displaced = golden_slot & strobe;

  rp_tmr_reg #(
      .WIDTH($bits(frame_event_t))
  ) u_event (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (frame_event_nxt),
      .o_q       (frame_event),
      .o_copy    (),
      .o_mismatch(frame_event_mismatch)
  );

  assign o_accept      = frame_event.accept;
  assign o_tag         = (frame_event.golden & ~frame_event.displaced) ? next_tag : prev_tag;
  assign o_tag_gap     = frame_event.tag_gap;
  assign o_missing     = frame_event.missing;
  assign o_inframe     = frame_event.inframe;
  assign o_dropped     = frame_event.dropped;
  assign o_golden_slot = frame_event.golden;
  assign o_displaced   = frame_event.displaced;

  // The window counts words 1 to 3 of the accepted frame, so it also indexes them.
  always_comb begin
    inframe_cnt_nxt = inframe_cnt - 1'b1;
    if (accept) inframe_cnt_nxt = INFRAME_CYCLES;
    if (i_soft_reset) inframe_cnt_nxt = '0;
  end

  rp_tmr_reg #(
      .WIDTH(INFRAME_W)
  ) u_inframe (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (accept | inframe_open | i_soft_reset),
      .i_d       (inframe_cnt_nxt),
      .o_q       (inframe_cnt),
      .o_copy    (),
      .o_mismatch(inframe_mismatch)
  );

  // GOLDEN FRAME
  assign golden_slot   = live & run_state & i_expect & i_golden_take;
  assign strobe_accept = strobe & ((i_state == SEQ_ARMED) | (run_state & i_expect));

  logic golden_r;
  logic golden_nxt;
  logic golden_mismatch;
  logic golden_word;

  assign golden_word = golden_slot | (golden_r & inframe_open & live);

  always_comb begin
    golden_nxt = golden_r & inframe_open;
    if (golden_slot) golden_nxt = 1'b1;
    if (i_soft_reset) golden_nxt = 1'b0;
  end

  rp_tmr_reg #(
      .WIDTH(1)
  ) u_golden (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (golden_nxt),
      .o_q       (golden_r),
      .o_copy    (),
      .o_mismatch(golden_mismatch)
  );

  // verilator lint_on PINCONNECTEMPTY

  // WORD INDEX
  logic      word_valid;
  word_idx_t word_idx;

  assign word_valid = accept | (inframe_open & live);
  assign word_idx   = word_idx_t'(-inframe_cnt);

  // WORD STAGE
  // The self-test finds the golden slot itself and drives golden word k from its word
  // register while word k is in this stage, so the golden word replaces the input word at the
  // gain stage.
  logic                 word_valid_r;
  logic                 word_golden_r;
  word_idx_t            word_idx_r;
  logic      [FE_W-1:0] word_cells_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r  <= 1'b0;
      word_golden_r <= 1'b0;
    end else begin
      word_valid_r  <= word_valid;
      word_golden_r <= golden_word;
    end
  end

  always_ff @(posedge i_clk) begin
    word_idx_r   <= word_idx;
    word_cells_r <= cells_r;
  end

  // RAW TAP
  // The raw words leave the word stage, a cycle after the input register, so that no input
  // port reaches the tap through the classification.
  assign o_raw_valid = word_valid_r & ~word_golden_r;
  assign o_raw_word  = word_cells_r;
  assign o_raw_idx   = word_idx_r;

  // GAIN TABLE
  logic [GAIN_WORD_W-1:0] gain_word;
  logic                   gain_host_rvalid;

  // verilator lint_off PINCONNECTEMPTY
  // An uncorrectable gain word reaches the host through the event count only.
  rp_cfg_table #(
      .DATA_W(GAIN_WORD_W),
      .WORDS (FE_WORDS),
      .IDX_W (WORD_IDX_W)
  ) u_gain_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_frame_rd   (word_valid_r),
      .i_frame_idx  (word_idx_r),
      .i_host_we    (i_gain_we),
      .i_host_rd    (i_gain_rd),
      .i_host_idx   (i_gain_idx),
      .i_host_wdata (i_gain_wdata),
      .o_host_rvalid(gain_host_rvalid),
      .o_data       (gain_word),
      .o_frame_ue   (),
      .o_ce         (o_gain_ce),
      .o_ue         (o_gain_ue)
  );
  // verilator lint_on PINCONNECTEMPTY

  // GAIN STAGE
  // The gain word register also returns a host read of the table, two cycles after i_gain_rd.
  logic                   gain_valid_r;
  logic [GAIN_WORD_W-1:0] gain_word_r;
  logic [       FE_W-1:0] gain_cells_r;
  logic                   gain_rdone_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_valid_r <= 1'b0;
      gain_rdone_r <= 1'b0;
    end else begin
      gain_valid_r <= word_valid_r & live;
      gain_rdone_r <= gain_host_rvalid;
    end
  end

  assign o_gain_rdone = gain_rdone_r;
  assign o_gain_rdata = gain_word_r;

  always_ff @(posedge i_clk) begin
    gain_word_r  <= gain_word;
    gain_cells_r <= word_golden_r ? i_golden_word : word_cells_r;
  end

  // MULTIPLY, ROUND, SATURATE
  act_t [FE_CELLS-1:0] act;

  for (genvar j = 0; j < FE_CELLS; j++) begin : g_act
    logic [   CELL_W-1:0] cell_value;
    logic [   GAIN_W-1:0] gain;
    logic                 mask;
    logic                 saturate;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [RAW_ACT_W-1:0] scaled;  // the bits below GAIN_FRAC only round
    /* verilator lint_on UNUSEDSIGNAL */

    assign cell_value = gain_cells_r[j*CELL_W+:CELL_W];
    assign gain       = gain_word_r[j*GAIN_ENTRY_W+:GAIN_W];
    assign mask       = gain_word_r[j*GAIN_ENTRY_W+GAIN_W];
    assign scaled     = RAW_ACT_W'(cell_value) * RAW_ACT_W'(gain) + ROUND_HALF;
    assign saturate   = |scaled[RAW_ACT_W-1:GAIN_FRAC+ACT_W];

    always_comb begin
      if (mask) begin
        act[j] = '0;
      end else if (saturate) begin
        act[j] = '1;
      end else begin
        act[j] = scaled[GAIN_FRAC+:ACT_W];
      end
    end
  end

  // LINK OUTPUTS
  // Every link presents the same word in the same step, so the W and N links share one
  // activation register. The E and S links are registered at the array corners instead, so they
  // leave a cycle earlier, straight from the gain stage. The corner register applies the soft
  // reset to the far valid itself.
  logic                     edge_valid_r;
  act_t      [FE_CELLS-1:0] edge_act_r;
  link_cfg_t [IN_LINKS-1:0] link_cfg_r;
  logic                     link_cfg_mismatch;

  // The active bank's pairs are registered every cycle, so no input reaches a link in its own
  // cycle. Counting the strobe at the pins as cycle 0, i_bank changes in cycle 2 and the register
  // in cycle 3, before the E and S selects act (cycles 3 to 6) and the W and N selects (4 to 7).
  // A register of the bank alone would put its fanout to all 48 select bits on the path to
  // o_edge_data, which then misses the array budget.
  // verilator lint_off PINCONNECTEMPTY
  rp_tmr_reg #(
      .WIDTH($bits(link_cfg_r))
  ) u_link_cfg (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (i_link_cfg[i_bank]),
      .o_q       (link_cfg_r),
      .o_copy    (),
      .o_mismatch(link_cfg_mismatch)
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edge_valid_r <= 1'b0;
    end else begin
      edge_valid_r <= gain_valid_r & live;
    end
  end

  always_ff @(posedge i_clk) begin
    edge_act_r <= act;
  end

  for (genvar l = 0; l < NEAR_LINKS; l++) begin : g_link
    act_t [1:0] pair_act;

    assign pair_act        = edge_act_r[2*link_cfg_r[l].pair+:2];
    assign o_edge_valid[l] = edge_valid_r;
    assign o_edge_data[l]  = {pair_act[1], pair_act[0]};
  end

  for (genvar f = 0; f < FAR_LINKS; f++) begin : g_far
    act_t [1:0] pair_act;

    assign pair_act       = act[2*link_cfg_r[NEAR_LINKS+f].pair+:2];
    assign o_far_valid[f] = gain_valid_r;
    assign o_far_data[f]  = {pair_act[1], pair_act[0]};
  end

  assign o_tmr_mismatch = strobe_mismatch | prev_tag_mismatch | inframe_mismatch | golden_mismatch |
      frame_event_mismatch | link_cfg_mismatch;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_accept_needs_armed_or_expect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> (i_state == SEQ_ARMED) || (i_expect && i_state == SEQ_RUN));

  a_strobe_classified_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) strobe |-> $onehot(
      {strobe_accept, frame_event_nxt.dropped}
  ));

  a_displaced_is_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frame_event_nxt.displaced |-> strobe_accept);

  a_expect_classified :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_expect && live |=> o_accept || o_missing);

  a_golden_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) golden_slot |-> i_expect && run_state);

  a_gain_read_outside_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gain_rd |=> !word_valid_r);

  a_expect_only_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_expect |-> run_state);

  a_expect_outside_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_expect |-> !inframe_open);

  // Word order on the links
  word_idx_t gain_idx_r;
  word_idx_t edge_idx_r;

  always_ff @(posedge i_clk) begin
    gain_idx_r <= word_idx_r;
    edge_idx_r <= gain_idx_r;
  end

  a_edge_first_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      edge_valid_r && (edge_idx_r == '0) |-> $past(
      accept, 3
  ));

  a_edge_next_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      edge_valid_r && (edge_idx_r != '0) |-> $past(
      edge_valid_r
  ) && ($past(
      edge_idx_r
  ) == edge_idx_r - 1'b1));

  a_far_first_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_far_valid[0] && (gain_idx_r == '0) |-> $past(
      accept, 2
  ));

  a_far_next_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_far_valid[0] && (gain_idx_r != '0) |-> $past(
      o_far_valid[0]
  ) && ($past(
      gain_idx_r
  ) == gain_idx_r - 1'b1));

  // The corner register must gate the far valid with the soft reset to match the link register
  a_far_one_cycle_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> edge_valid_r == $past(
      o_far_valid[0] && !i_soft_reset
  ));

  // The pairs may change with word 0 on the E and S links, never after it
  a_pairs_steady_on_links :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_far_valid[0] && (gain_idx_r != '0)) || edge_valid_r |-> $stable(
      link_cfg_r
  ));

  // i_bank must hold from the cycle before word 0 on the E and S links to the cycle before the
  // last word on the W and N links
  a_bank_steady_on_links :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_far_valid[0] && (gain_idx_r != '0)) || edge_valid_r |-> $past(
      i_bank
  ) == $past(
      i_bank, 2
  ));

  for (genvar l = 0; l < NEAR_LINKS; l++) begin : g_sva_link
    a_link_default_timing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset)
        accept |-> ##3 o_edge_valid[l] [* FE_WORDS]);
  end

  for (genvar f = 0; f < FAR_LINKS; f++) begin : g_sva_far
    a_far_default_timing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset)
        accept |-> ##2 o_far_valid[f] [* FE_WORDS]);
  end
`endif

endmodule
