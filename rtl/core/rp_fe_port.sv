// Front-end input port with frame alignment and the gain and mask stage.
module rp_fe_port
  import rp_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_soft_reset,
    input  logic       [       FE_W-1:0] i_fe_cells,
    input  logic                         i_fe_strobe,
    input  tag_t                         i_fe_tag,
    input  seq_state_e                   i_state,
    input  logic                         i_expect,
    input  logic                         i_golden_take,
    input  ii_t                          i_ii,
    input  link_cfg_t  [   IN_LINKS-1:0] i_link_cfg,
    output logic                         o_accept,
    output tag_t                         o_tag,
    output logic                         o_tag_gap,
    output logic                         o_missing,
    output logic                         o_offphase,
    output logic                         o_inframe,
    output logic                         o_dropped,
    output logic                         o_golden_slot,
    output logic                         o_displaced,
    output logic                         o_golden_rd,
    output logic       [            1:0] o_golden_idx,
    input  logic       [       FE_W-1:0] i_golden_word,
    output logic       [   IN_LINKS-1:0] o_edge_valid,
    output link_t      [   IN_LINKS-1:0] o_edge_data,
    output logic                         o_raw_valid,
    output logic       [       FE_W-1:0] o_raw_word,
    output logic       [            1:0] o_raw_idx,
    input  logic                         i_gain_we,
    input  logic                         i_gain_rd,
    input  logic       [            1:0] i_gain_idx,
    input  logic       [GAIN_WORD_W-1:0] i_gain_wdata,
    output logic                         o_gain_rdone,
    output logic       [GAIN_WORD_W-1:0] o_gain_rdata,
    output logic                         o_gain_ce,
    output logic                         o_gain_ue,
    output logic                         o_tmr_mismatch
);

  localparam int GAIN_ECC_W = ecc_width(GAIN_WORD_W);
  localparam int GAIN_CODE_W = GAIN_WORD_W + GAIN_ECC_W;
  localparam int WORD_IDX_W = 2;
  localparam int INFRAME_W = 2;
  localparam logic [INFRAME_W-1:0] INFRAME_CYCLES = 2'd3;
  localparam int SCRUB_W = 8;
  localparam int RAW_ACT_W = CELL_W + GAIN_W;
  localparam logic [RAW_ACT_W-1:0] ROUND_HALF = RAW_ACT_W'(1 << (GAIN_FRAC - 1));

  localparam int LINK_POS_W = 5;
  localparam logic [LINK_POS_W-1:0] LINK_POS_LAST = LINK_POS_W'(FE_WORDS + (1 << LINK_DELAY_W) - 1);

  typedef logic [WORD_IDX_W-1:0] word_idx_t;

  typedef struct packed {
    logic [LINK_POS_W-1:0] pos;
    logic                  busy;
  } link_count_t;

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

  assign o_accept     = accept;
  assign o_tag        = (golden_slot & ~strobe) ? next_tag : tag_r;
  assign next_tag     = prev_tag + 1'b1;
  assign o_tag_gap    = strobe_accept & run_state & (tag_r != next_tag);
  assign o_missing    = i_expect & ~strobe;
  assign o_inframe    = strobe & inframe_open;
  assign o_offphase   = strobe & run_state & ~i_expect & ~inframe_open;
  assign o_dropped    = strobe & ~accept;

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
  assign o_golden_slot = golden_slot;
  assign o_displaced   = golden_slot & strobe;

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

  // RAW TAP
  logic      word_valid;
  word_idx_t word_idx;

  assign word_valid   = accept | (inframe_open & live);
  assign word_idx     = word_idx_t'(-inframe_cnt);

  assign o_raw_valid  = word_valid & ~golden_word;
  assign o_raw_word   = cells_r;
  assign o_raw_idx    = word_idx;
  assign o_golden_rd  = golden_word;
  assign o_golden_idx = word_idx;

  // WORD STAGE
  logic                 word_valid_r;
  word_idx_t            word_idx_r;
  logic      [FE_W-1:0] word_cells_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
    end else begin
      word_valid_r <= word_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    word_idx_r   <= word_idx;
    word_cells_r <= golden_word ? i_golden_word : cells_r;
  end

  // SCRUB TIMER
  // A frame word has the decoder first, so a due scrub waits for a free cycle.
  logic      [SCRUB_W-1:0] scrub_timer_r;
  logic                    scrub_pending_r;
  word_idx_t               scrub_idx_r;
  logic                    scrub_go;

  assign scrub_go = scrub_pending_r & ~word_valid_r & ~i_gain_rd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_timer_r   <= '0;
      scrub_pending_r <= 1'b0;
      scrub_idx_r     <= '0;
    end else begin
      scrub_timer_r <= scrub_timer_r + 1'b1;
      if (scrub_timer_r == '1) begin
        scrub_pending_r <= 1'b1;
      end else if (scrub_go) begin
        scrub_pending_r <= 1'b0;
      end
      if (scrub_go) begin
        scrub_idx_r <= scrub_idx_r + 1'b1;
      end
    end
  end

  // GAIN TABLE DECODE
  logic      [GAIN_CODE_W-1:0] gain_code_r  [0:FE_WORDS-1];
  logic      [GAIN_CODE_W-1:0] dec_code;
  logic      [GAIN_WORD_W-1:0] dec_data;
  logic      [GAIN_CODE_W-1:0] dec_fix_mask;
  logic      [ GAIN_ECC_W-1:0] wr_check;
  word_idx_t                   dec_idx;
  logic                        dec_active;
  logic                        dec_single;
  logic                        dec_double;
  logic                        write_back;

  always_comb begin
    dec_idx = scrub_idx_r;
    if (i_gain_rd) dec_idx = i_gain_idx;
    if (word_valid_r) dec_idx = word_idx_r;
  end

  assign dec_code   = gain_code_r[dec_idx];
  assign dec_active = word_valid_r | i_gain_rd | scrub_go;

  rp_secded_dec #(
      .DATA_W(GAIN_WORD_W)
  ) u_gain_dec (
      .i_data    (dec_code[GAIN_WORD_W-1:0]),
      .i_check   (dec_code[GAIN_CODE_W-1:GAIN_WORD_W]),
      .o_data    (dec_data),
      .o_single  (dec_single),
      .o_double  (dec_double),
      .o_fix_mask(dec_fix_mask)
  );

  rp_secded_enc #(
      .DATA_W(GAIN_WORD_W)
  ) u_gain_enc (
      .i_data (i_gain_wdata),
      .o_check(wr_check)
  );

  // GAIN TABLE WRITE
  // A port write to the word being corrected carries newer data, so it cancels the write-back.
  assign write_back = dec_active & dec_single & ~(i_gain_we & (i_gain_idx == dec_idx));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int w = 0; w < FE_WORDS; w++) begin
        gain_code_r[w] <= '0;
      end
    end else begin
      for (int w = 0; w < FE_WORDS; w++) begin
        if (i_gain_we && (i_gain_idx == word_idx_t'(w))) begin
          gain_code_r[w] <= {wr_check, i_gain_wdata};
        end else if (write_back && (dec_idx == word_idx_t'(w))) begin
          gain_code_r[w] <= dec_code ^ dec_fix_mask;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_gain_ce <= 1'b0;
      o_gain_ue <= 1'b0;
    end else begin
      o_gain_ce <= dec_active & dec_single;
      o_gain_ue <= dec_active & dec_double;
    end
  end

  // GAIN STAGE
  // The gain word register also returns a host read of the table, one cycle after i_gain_rd.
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
      gain_rdone_r <= i_gain_rd;
    end
  end

  assign o_gain_rdone = gain_rdone_r;
  assign o_gain_rdata = gain_word_r;

  always_ff @(posedge i_clk) begin
    gain_word_r  <= dec_data;
    gain_cells_r <= word_cells_r;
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

  // FRAME POSITION
  // Counts from the accept of a frame, so word k is in the gain stage at position k + 1. A
  // frame accepted before the count ends restarts it, which is safe because every word a link
  // still presents lies below position II.
  link_count_t link_count;
  link_count_t link_count_nxt;
  logic        link_count_mismatch;

  always_comb begin
    link_count_nxt.pos  = link_count.pos + 1'b1;
    link_count_nxt.busy = link_count.busy & (link_count.pos != LINK_POS_LAST);
    if (accept) link_count_nxt = '{pos: '0, busy: 1'b1};
    if (i_soft_reset) link_count_nxt = '{pos: '0, busy: 1'b0};
  end

  // verilator lint_off PINCONNECTEMPTY
  rp_tmr_reg #(
      .WIDTH($bits(link_count_t))
  ) u_link_count (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (accept | link_count.busy | i_soft_reset),
      .i_d       (link_count_nxt),
      .o_q       (link_count),
      .o_copy    (),
      .o_mismatch(link_count_mismatch)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_tmr_mismatch = strobe_mismatch | prev_tag_mismatch | inframe_mismatch | golden_mismatch |
      link_count_mismatch;

  // FRAME BUFFER
  word_idx_t                gain_idx_r;
  act_t      [FE_CELLS-1:0] frame_buf_r[FE_WORDS];

  always_ff @(posedge i_clk) begin
    gain_idx_r <= word_idx_r;
  end

  for (genvar k = 0; k < FE_WORDS; k++) begin : g_frame_buf
    always_ff @(posedge i_clk) begin
      if (gain_valid_r && (gain_idx_r == word_idx_t'(k))) begin
        frame_buf_r[k] <= act;
      end
    end
  end

  // LINK SELECTS
  // The select of each link is registered one cycle ahead from the position, so only the word
  // and pair multiplexers sit between the buffer and the tile input registers.
  logic pos_legal;

  assign pos_legal = (II_W'(link_count.pos) < i_ii);

  for (genvar l = 0; l < IN_LINKS; l++) begin : g_link
    logic      [LINK_POS_W:0] offset;  // position less delay and one, negative before word 0
    logic                     sel_valid_r;
    word_idx_t                sel_word_r;
    act_t      [         1:0] pair_act;

    assign offset = {1'b0, link_count.pos} - (LINK_POS_W + 1)'(i_link_cfg[l].delay) - 1'b1;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sel_valid_r <= 1'b0;
      end else begin
        sel_valid_r <= link_count.busy & live & pos_legal & (offset[LINK_POS_W:WORD_IDX_W] == '0);
      end
    end

    always_ff @(posedge i_clk) begin
      sel_word_r <= offset[WORD_IDX_W-1:0];
    end

    assign pair_act        = frame_buf_r[sel_word_r][2*i_link_cfg[l].pair+:2];
    assign o_edge_valid[l] = sel_valid_r;
    assign o_edge_data[l]  = {pair_act[1], pair_act[0]};
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_accept_needs_armed_or_expect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_accept |-> (i_state == SEQ_ARMED) || (i_expect && i_state == SEQ_RUN));

  a_strobe_classified_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) strobe |-> $onehot(
      {strobe_accept, o_dropped}
  ));

  a_displaced_is_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_displaced |-> strobe_accept);

  a_golden_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) golden_slot |-> i_expect && run_state);

  a_gain_read_outside_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gain_rd |-> !word_valid_r);

  a_expect_only_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_expect |-> run_state);

  a_expect_outside_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_expect |-> !inframe_open);

  // Every word a link may still present has left the buffer when the next frame starts.
  logic [LINK_DELAY_W-1:0] delay_max;
  int                      pos_done;

  always_comb begin
    delay_max = '0;
    for (int l = 0; l < IN_LINKS; l++) begin
      if (i_link_cfg[l].delay > delay_max) delay_max = i_link_cfg[l].delay;
    end
    pos_done = FE_WORDS + int'(delay_max);
    if (pos_done > int'(i_ii) - 1) pos_done = int'(i_ii) - 1;
  end

  a_frame_buffer_words_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_accept && link_count.busy |-> int'(link_count.pos) >= pos_done);

  for (genvar l = 0; l < IN_LINKS; l++) begin : g_sva_link
    a_link_needs_frame :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_edge_valid[l] |-> $past(
        link_count.busy
    ));

    a_link_default_timing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset)
        o_accept && (i_link_cfg[l].delay == '0) |-> ##3 o_edge_valid[l] [* FE_WORDS]);
  end

  a_gain_events_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_gain_ce && o_gain_ue));
`endif

endmodule
