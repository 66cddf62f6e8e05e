// Serial anomaly scorer with threshold, prescale and the score configuration registers.
module rp_scorer
  import rp_pkg::*;
  import rp_reg_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_soft_reset,
    input  logic                      i_frame_valid,
    input  latent_frame_t             i_frame,
    input  logic          [      1:0] i_latent_signed,  // sign mode of each bank
    input  logic                      i_reg_wr,
    input  reg_addr_t                 i_reg_addr,
    input  reg_data_t                 i_reg_wdata,
    input  logic                      i_host_bank,
    input  logic                      i_active_bank,
    input  logic                      i_swap_busy,
    output logic                      o_refused,        // cycle after a refused write
    output logic          [      1:0] o_bank_wr,        // cycle after a taken write
    output reg_data_t                 o_reg_rdata,      // cycle after i_reg_addr
    output logic                      o_reg_rhit,       // cycle after i_reg_addr
    output logic                      o_dec_valid,
    output logic                      o_dec_trigger,
    output logic                      o_dec_pass,       // front-end frame above the threshold
    output logic          [ACT_W-1:0] o_dec_score,
    output tag_t                      o_dec_tag,
    output frame_flags_t              o_dec_flags,
    output logic                      o_dec_bank,
    output logic                      o_tmr_mismatch
);

  localparam int IDX_W = $clog2(LATENTS);
  localparam int DIFF_W = ACT_W + 1;
  localparam int SQ_W = 2 * ACT_W;
  localparam int WEIGHT_W = 8;
  localparam int PROD_SUM_W = SQ_W + WEIGHT_W;
  localparam int SUM_W = PROD_SUM_W + IDX_W;  // 16 * 255 * 255**2 < 2**28
  localparam int SHIFT_W = 5;
  localparam int SCORE_W = ACT_W;
  localparam int PRESCALE_W = 8;
  localparam int STAGES = 3;  // difference, square, weighted square
  localparam logic [IDX_W-1:0] LAST_IDX = IDX_W'(LATENTS - 1);

  typedef logic [IDX_W-1:0] idx_t;

  // CONTROL STATE
  // Everything that sequences a frame or moves the prescale phase is triplicated, so an upset
  // can change one score but never add, drop or shift a decision.
  typedef struct packed {
    logic                  busy;          // a frame is in the difference stage
    idx_t                  idx;           // latent in the difference stage
    logic                  selftest_a;    // frame in the difference stage
    logic                  bank_a;
    logic [STAGES-1:0]     first;         // latent 0 leaves stage n
    logic [STAGES-1:0]     last;          // latent 15 leaves stage n
    logic                  sum_done;      // sum complete, decision next
    logic                  selftest_e;    // frame in the decision stage
    logic                  bank_e;
    logic                  dec_valid;
    logic                  dec_selftest;
    logic                  dec_bank;
    logic [PRESCALE_W-1:0] prescale_cnt;
  } ctrl_t;

  ctrl_t ctrl;
  ctrl_t ctrl_nxt;
  logic  ctrl_mismatch;

  // verilator lint_off PINCONNECTEMPTY
  // Only the voted value of the triplicated registers is used.
  rp_tmr_reg #(
      .WIDTH($bits(ctrl_t))
  ) u_ctrl (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (ctrl_nxt),
      .o_q       (ctrl),
      .o_copy    (),
      .o_mismatch(ctrl_mismatch)
  );

  // CONFIGURATION REGISTERS
  // One copy per bank. The active copy takes every write, the shadow copy every write except
  // while a swap is pending or in progress, because the frames of the old bank still read it.
  logic                                               in_mean;
  logic                                               in_weight;
  logic                                               in_cfg;
  logic                                               host_open;
  logic [MEM_BANKS-1:0]                               bank_wr;
  logic                                               refused;
  logic [MEM_BANKS-1:0][   LATENTS-1:0][   ACT_W-1:0] mean;
  logic [MEM_BANKS-1:0][   LATENTS-1:0][WEIGHT_W-1:0] weight;
  logic [MEM_BANKS-1:0][   SHIFT_W-1:0]               shift;
  logic [MEM_BANKS-1:0][   SCORE_W-1:0]               threshold;
  logic [MEM_BANKS-1:0][PRESCALE_W-1:0]               prescale;
  logic [MEM_BANKS-1:0][   LATENTS-1:0]               mean_mismatch;
  logic [MEM_BANKS-1:0][   LATENTS-1:0]               weight_mismatch;
  logic [MEM_BANKS-1:0][           2:0]               scalar_mismatch;

  assign in_mean   = (i_reg_addr >= ADDR_SCORE_MEAN_FIRST) &&
                     (i_reg_addr < ADDR_SCORE_MEAN_FIRST + REG_ADDR_W'(LATENTS));
  assign in_weight = (i_reg_addr >= ADDR_SCORE_WEIGHT_FIRST) &&
                     (i_reg_addr < ADDR_SCORE_WEIGHT_FIRST + REG_ADDR_W'(LATENTS));
  assign in_cfg    = in_mean || in_weight || (i_reg_addr == ADDR_SCORE_SHIFT) ||
                     (i_reg_addr == ADDR_THRESHOLD) || (i_reg_addr == ADDR_PRESCALE);
  assign host_open = (i_host_bank == i_active_bank) || !i_swap_busy;
  assign refused = i_reg_wr && in_cfg && !host_open;

  for (genvar b = 0; b < MEM_BANKS; b++) begin : g_bank
    assign bank_wr[b] = i_reg_wr && host_open && (i_host_bank == 1'(b));

    for (genvar i = 0; i < LATENTS; i++) begin : g_cfg
      rp_tmr_reg #(
          .WIDTH(ACT_W)
      ) u_mean (
          .i_clk     (i_clk),
          .i_rst_n   (i_rst_n),
          .i_en      (bank_wr[b] && (i_reg_addr == ADDR_SCORE_MEAN_FIRST + REG_ADDR_W'(i))),
          .i_d       (i_reg_wdata),
          .o_q       (mean[b][i]),
          .o_copy    (),
          .o_mismatch(mean_mismatch[b][i])
      );

      rp_tmr_reg #(
          .WIDTH(WEIGHT_W)
      ) u_weight (
          .i_clk     (i_clk),
          .i_rst_n   (i_rst_n),
          .i_en      (bank_wr[b] && (i_reg_addr == ADDR_SCORE_WEIGHT_FIRST + REG_ADDR_W'(i))),
          .i_d       (i_reg_wdata),
          .o_q       (weight[b][i]),
          .o_copy    (),
          .o_mismatch(weight_mismatch[b][i])
      );
    end

    rp_tmr_reg #(
        .WIDTH(SHIFT_W)
    ) u_shift (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_en      (bank_wr[b] && (i_reg_addr == ADDR_SCORE_SHIFT)),
        .i_d       (i_reg_wdata[SHIFT_W-1:0]),
        .o_q       (shift[b]),
        .o_copy    (),
        .o_mismatch(scalar_mismatch[b][0])
    );

    rp_tmr_reg #(
        .WIDTH(SCORE_W)
    ) u_threshold (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_en      (bank_wr[b] && (i_reg_addr == ADDR_THRESHOLD)),
        .i_d       (i_reg_wdata),
        .o_q       (threshold[b]),
        .o_copy    (),
        .o_mismatch(scalar_mismatch[b][1])
    );

    rp_tmr_reg #(
        .WIDTH(PRESCALE_W)
    ) u_prescale (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_en      (bank_wr[b] && (i_reg_addr == ADDR_PRESCALE)),
        .i_d       (i_reg_wdata),
        .o_q       (prescale[b]),
        .o_copy    (),
        .o_mismatch(scalar_mismatch[b][2])
    );
  end

  // WRITE EVENTS
  // The refusal and the bank writes go to the sticky status and the clean states, which are
  // control, so the pulses are triplicated as well.
  typedef struct packed {
    logic                 refused;
    logic [MEM_BANKS-1:0] bank_wr;
  } wr_event_t;

  wr_event_t wr_event;
  wr_event_t wr_event_nxt;
  logic      wr_event_mismatch;

  assign wr_event_nxt = '{refused: refused, bank_wr: bank_wr & {MEM_BANKS{in_cfg}}};

  rp_tmr_reg #(
      .WIDTH($bits(wr_event_t))
  ) u_wr_event (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (wr_event_nxt),
      .o_q       (wr_event),
      .o_copy    (),
      .o_mismatch(wr_event_mismatch)
  );

  // verilator lint_on PINCONNECTEMPTY

  assign o_refused = wr_event.refused;
  assign o_bank_wr = wr_event.bank_wr;
  assign o_tmr_mismatch = ctrl_mismatch | wr_event_mismatch | (|mean_mismatch) |
      (|weight_mismatch) | (|scalar_mismatch);

  // REGISTER READ
  // The answer for i_reg_addr is registered, so the register file takes it one cycle later.
  // Read data and hit are single flops, loaded every cycle, so an upset changes at most one
  // answer.
  idx_t      read_idx;
  reg_data_t rdata;
  logic      rhit;
  reg_data_t rdata_r;
  logic      rhit_r;

  assign read_idx = i_reg_addr[IDX_W-1:0];

  always_comb begin
    rhit  = 1'b1;
    rdata = '0;
    if (in_mean) begin
      rdata = mean[i_host_bank][read_idx];
    end else if (in_weight) begin
      rdata = weight[i_host_bank][read_idx];
    end else if (i_reg_addr == ADDR_SCORE_SHIFT) begin
      rdata = REG_DATA_W'(shift[i_host_bank]);
    end else if (i_reg_addr == ADDR_THRESHOLD) begin
      rdata = threshold[i_host_bank];
    end else if (i_reg_addr == ADDR_PRESCALE) begin
      rdata = prescale[i_host_bank];
    end else begin
      rhit = 1'b0;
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

  assign o_reg_rdata = rdata_r;
  assign o_reg_rhit  = rhit_r;

  // FRAME LOAD
  // Latent 0 is scored first, so the latents wait in a shift register.
  logic load;
  logic [LATENTS-1:0][ACT_W-1:0] latent_r;
  logic signed_r;
  tag_t tag_a_r;
  tag_t tag_e_r;
  /* verilator lint_off UNUSEDSIGNAL */
  frame_flags_t flags_a_r;  // the self-test bit travels in the control state
  frame_flags_t flags_e_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic a_first;
  logic a_last;

  assign load    = i_frame_valid & ~i_soft_reset;
  assign a_first = ctrl.busy & (ctrl.idx == '0);
  assign a_last  = ctrl.busy & (ctrl.idx == LAST_IDX);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latent_r  <= '0;
      signed_r  <= 1'b0;
      tag_a_r   <= '0;
      flags_a_r <= '0;
      tag_e_r   <= '0;
      flags_e_r <= '0;
    end else begin
      if (load) begin
        latent_r  <= i_frame.latent;
        signed_r  <= i_latent_signed[i_frame.bank];
        tag_a_r   <= i_frame.tag;
        flags_a_r <= i_frame.flags;
      end else if (ctrl.busy) begin
        latent_r <= {ACT_W'(0), latent_r[LATENTS-1:1]};
      end
      if (a_last) begin
        tag_e_r   <= tag_a_r;
        flags_e_r <= flags_a_r;
      end
    end
  end

  // DIFFERENCE
  logic signed [  DIFF_W-1:0] z_ext;
  logic signed [  DIFF_W-1:0] m_ext;
  logic signed [  DIFF_W-1:0] diff_r;
  logic        [WEIGHT_W-1:0] weight_b_r;

  assign z_ext = {signed_r & latent_r[0][ACT_W-1], latent_r[0]};
  assign m_ext = {signed_r & mean[ctrl.bank_a][ctrl.idx][ACT_W-1], mean[ctrl.bank_a][ctrl.idx]};

  always_ff @(posedge i_clk) begin
    diff_r     <= z_ext - m_ext;
    weight_b_r <= weight[ctrl.bank_a][ctrl.idx];
  end

  // SQUARE
  logic [ACT_W-1:0] magnitude;
  logic [SQ_W-1:0] square_r;
  logic [WEIGHT_W-1:0] weight_c_r;

  // The difference lies in -255..255, so its magnitude fits eight bits.
  assign magnitude = ACT_W'(diff_r[DIFF_W-1] ? -diff_r : diff_r);

  always_ff @(posedge i_clk) begin
    square_r   <= SQ_W'(magnitude) * SQ_W'(magnitude);
    weight_c_r <= weight_b_r;
  end

  // WEIGHT
  logic [PROD_SUM_W-1:0] product_r;

  always_ff @(posedge i_clk) begin
    product_r <= PROD_SUM_W'(weight_c_r) * PROD_SUM_W'(square_r);
  end

  // ACCUMULATE
  logic [SUM_W-1:0] sum_r;

  always_ff @(posedge i_clk) begin
    if (ctrl.first[STAGES-1]) begin
      sum_r <= SUM_W'(product_r);
    end else begin
      sum_r <= sum_r + SUM_W'(product_r);
    end
  end

  // SCORE AND DECISION
  logic [   SHIFT_W-1:0] frame_shift;
  logic [   SCORE_W-1:0] frame_threshold;
  logic [PRESCALE_W-1:0] frame_prescale;
  logic [     SUM_W-1:0] shifted;
  logic [   SCORE_W-1:0] score;
  logic                  pass;
  logic                  front_end;
  logic                  prescale_zero;
  logic [  PRESCALE_W:0] prescale_next;

  assign frame_shift     = shift[ctrl.bank_e];
  assign frame_threshold = threshold[ctrl.bank_e];
  assign frame_prescale  = prescale[ctrl.bank_e];
  assign shifted         = sum_r >> frame_shift;
  assign score           = (|shifted[SUM_W-1:SCORE_W]) ? '1 : shifted[SCORE_W-1:0];
  assign pass            = (score > frame_threshold);
  assign front_end       = ~ctrl.selftest_e;
  assign prescale_zero   = (ctrl.prescale_cnt == '0);
  assign prescale_next   = {1'b0, ctrl.prescale_cnt} + 1'b1;

  logic                       dec_trigger_r;
  logic                       dec_pass_r;
  logic         [SCORE_W-1:0] dec_score_r;
  tag_t                       dec_tag_r;
  /* verilator lint_off UNUSEDSIGNAL */
  frame_flags_t               dec_flags_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_trigger_r <= 1'b0;
      dec_pass_r    <= 1'b0;
      dec_score_r   <= '0;
      dec_tag_r     <= '0;
      dec_flags_r   <= '0;
    end else if (ctrl.sum_done) begin
      dec_trigger_r <= pass & prescale_zero & front_end & ~flags_e_r.invalid;
      dec_pass_r    <= pass & front_end;
      dec_score_r   <= score;
      dec_tag_r     <= tag_e_r;
      dec_flags_r   <= flags_e_r;
    end
  end

  assign o_dec_valid = ctrl.dec_valid;
  assign o_dec_trigger = dec_trigger_r;
  assign o_dec_pass = dec_pass_r;
  assign o_dec_score = dec_score_r;
  assign o_dec_tag = dec_tag_r;
  assign o_dec_bank = ctrl.dec_bank;
  assign o_dec_flags = '{
          selftest: ctrl.dec_selftest,
          tag_gap: dec_flags_r.tag_gap,
          ecc: dec_flags_r.ecc,
          invalid: dec_flags_r.invalid
      };

  // CONTROL UPDATE
  always_comb begin
    ctrl_nxt = ctrl;

    // difference stage
    if (ctrl.busy) begin
      ctrl_nxt.idx  = ctrl.idx + 1'b1;
      ctrl_nxt.busy = ~a_last;
    end
    if (load) begin
      ctrl_nxt.busy       = 1'b1;
      ctrl_nxt.idx        = '0;
      ctrl_nxt.selftest_a = i_frame.flags.selftest;
      ctrl_nxt.bank_a     = i_frame.bank;
    end

    // first and last latent through the pipeline
    ctrl_nxt.first    = {ctrl.first[STAGES-2:0], a_first};
    ctrl_nxt.last     = {ctrl.last[STAGES-2:0], a_last};
    ctrl_nxt.sum_done = ctrl.last[STAGES-1];
    if (a_last) begin
      ctrl_nxt.selftest_e = ctrl.selftest_a;
      ctrl_nxt.bank_e     = ctrl.bank_a;
    end

    // decision and prescale
    ctrl_nxt.dec_valid = ctrl.sum_done;
    if (ctrl.sum_done) begin
      ctrl_nxt.dec_selftest = ctrl.selftest_e;
      ctrl_nxt.dec_bank     = ctrl.bank_e;
    end

    // One count serves both banks, so a swap neither restarts nor skips the prescale phase.
    if (ctrl.sum_done && front_end) begin
      ctrl_nxt.prescale_cnt = (prescale_next >= {1'b0, frame_prescale}) ? '0 :
          prescale_next[PRESCALE_W-1:0];
    end

    // A soft reset drops every frame in the scorer and restarts the prescale phase.
    if (i_soft_reset) begin
      ctrl_nxt = '0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_frame_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_tmr_mismatch)
      i_frame_valid |-> !ctrl.busy || a_last);

  a_one_decision_per_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_tmr_mismatch || i_soft_reset)
      load |-> ##(LATENTS + STAGES + 1) ctrl.sum_done);

  a_decision_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_tmr_mismatch)
      ctrl.dec_valid |=> !ctrl.dec_valid);

  a_trigger_only_front_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_valid && o_dec_trigger |-> !o_dec_flags.selftest && !o_dec_flags.invalid);

  a_prescale_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_tmr_mismatch || i_soft_reset)
      ctrl.sum_done && front_end && frame_prescale > 1 |=> ctrl.prescale_cnt < $past(
      frame_prescale
  ));

  a_shadow_write_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_tmr_mismatch)
      i_reg_wr && in_cfg && i_swap_busy && i_host_bank != i_active_bank |=> o_refused &&
      o_bank_wr == '0);

  a_one_copy_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || o_tmr_mismatch)
      !(o_bank_wr[0] && o_bank_wr[1]) && !(o_refused && (|o_bank_wr)));
`endif

endmodule
