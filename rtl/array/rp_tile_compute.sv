// Compute datapath of one tile, from the operand bytes to the compute output register.
module rp_tile_compute
  import rp_pkg::*;
  import rp_sched_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  sched_ctrl_t            i_ctrl,
    input  rq_coef_t               i_coef,
    input  wgt_word_t              i_wgt,
    input  link_t       [DIRS-1:0] i_in,
    input  link_t                  i_cin,
    output link_t                  o_cout,
    output logic                   o_tmr_mismatch
);

  localparam int BANKS = 2;
  localparam int BANK_W = $clog2(BANKS);
  localparam int RED_LANE_W = $clog2(GROUP_LANES);
  localparam int TMR_COPIES = 3;
  localparam int OPERAND_REGS = DIRS + 1;  // N, E, S, W, compute input
  localparam int REG_C = DIRS;
  localparam int QUAD_PAIRS = 10;
  localparam int QUAD_BYTES = 4;
  localparam int PARTNER_HI_W = ACC_W - LINK_W;
  localparam int CLAMP_W = 10;  // floor quotient before rounding
  localparam int ROUND_W = CLAMP_W + 1;
  localparam logic signed [ROUND_W-1:0] RELU_MAX = 255;
  localparam logic signed [ROUND_W-1:0] BYTE_MAX = 127;
  localparam logic signed [ROUND_W-1:0] BYTE_MIN = -128;
  localparam int FWD_CAP_BIT = 2;  // set for the capture codes 4 to 7
  localparam int FWD_GROUP_BIT = 1;
  localparam int FWD_HIGH_BIT = 0;

  // quad operand pairs (A, B) by mac_sel
  // verilog_format: off
  localparam int QUAD_A[QUAD_PAIRS] = '{
      DIR_N, DIR_N, DIR_N, DIR_N, DIR_E, DIR_E, DIR_E, DIR_S, DIR_S, DIR_W
  };
  localparam int QUAD_B[QUAD_PAIRS] = '{
      DIR_E, DIR_S, DIR_W, REG_C, DIR_S, DIR_W, REG_C, DIR_W, REG_C, REG_C
  };
  // verilog_format: on

  typedef logic signed [RQ_PROD_W-1:0] rq_prod_t;

  typedef struct packed {
    logic en;
    logic bank;
    logic clear;
  } acc_ctrl_t;

  // OPERANDS
  link_t [OPERAND_REGS-1:0] operand_word;
  act_t [OPND_BYTES-1:0] operand_byte;
  logic [OPND_BYTES-1:0] mac_sel_dec;
  act_t bcast_byte;
  link_t quad_a_word;
  link_t quad_b_word;
  act_t [QUAD_BYTES-1:0] quad_byte;
  act_t [LANES-1:0] lane_operand;

  assign operand_word = {i_cin, i_in};
  assign operand_byte = operand_word;

  always_comb begin
    bcast_byte = '0;
    for (int k = 0; k < OPND_BYTES; k++) begin
      mac_sel_dec[k] = (i_ctrl.mac_sel == MAC_SEL_W'(k));
      bcast_byte |= {ACT_W{mac_sel_dec[k]}} & operand_byte[k];
    end
  end

  always_comb begin
    quad_a_word = '0;
    quad_b_word = '0;
    for (int p = 0; p < QUAD_PAIRS; p++) begin
      quad_a_word |= {LINK_W{mac_sel_dec[p]}} & operand_word[QUAD_A[p]];
      quad_b_word |= {LINK_W{mac_sel_dec[p]}} & operand_word[QUAD_B[p]];
    end
  end

  assign quad_byte = {quad_b_word, quad_a_word};

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      case (i_ctrl.mac_mode)
        MODE_BCAST: lane_operand[l] = bcast_byte;
        MODE_QUAD:  lane_operand[l] = quad_byte[l%QUAD_BYTES];
        MODE_OCTET: lane_operand[l] = operand_byte[l];
        default:    lane_operand[l] = '0;
      endcase
    end
  end

  // MULTIPLY
  prod_t [LANES-1:0] prod_nxt;
  prod_t [LANES-1:0] prod_r;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      prod_nxt[l] = PROD_W'($signed({1'b0, lane_operand[l]}) * $signed(i_wgt[l]));
    end
  end

  always_ff @(posedge i_clk) begin
    prod_r <= prod_nxt;
  end

  // ACCUMULATE
  acc_ctrl_t acc_ctrl_nxt;
  acc_ctrl_t acc_ctrl_q;
  logic acc_mismatch;
  acc_ctrl_t [TMR_COPIES-1:0] unused_acc_copy;
  acc_t [LANES-1:0][BANKS-1:0] bank_value;
  logic [LANES-1:0][BANKS-1:0] bank_en;
  acc_t [LANES-1:0] acc_nxt;

  assign acc_ctrl_nxt.en = i_ctrl.mac_en;
  assign acc_ctrl_nxt.bank = i_ctrl.mac_bank;
  assign acc_ctrl_nxt.clear = i_ctrl.mac_clear;

  rp_tmr_reg #(
      .WIDTH($bits(acc_ctrl_t))
  ) u_acc_ctrl (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (acc_ctrl_nxt),
      .o_q       (acc_ctrl_q),
      .o_copy    (unused_acc_copy),
      .o_mismatch(acc_mismatch)
  );

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    acc_t acc_addend;

    assign acc_addend = acc_ctrl_q.clear ? '0 : bank_value[l][acc_ctrl_q.bank];
    assign acc_nxt[l] = acc_addend + ACC_W'($signed(prod_r[l]));

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic bank_clk;
      acc_t bank_r;

      assign bank_en[l][b] = acc_ctrl_q.en && (acc_ctrl_q.bank == BANK_W'(b));

      rp_clk_gate u_gate (
          .i_clk    (i_clk),
          .i_en     (bank_en[l][b]),
          .i_test_en(1'b0),
          .o_gclk   (bank_clk)
      );

      always_ff @(posedge bank_clk) begin
        bank_r <= acc_nxt[l];
      end

      assign bank_value[l][b] = bank_r;
    end
  end

  // REDUCER
  logic red_load;
  logic red_add;
  logic red_partner_lo;
  logic [GROUPS-1:0] red_partner_add;
  logic [GROUP_LANES-1:0][BANKS-1:0] red_read_sel;
  acc_t [GROUPS-1:0] red_read;
  logic [GROUPS-1:0] cap_en;
  acc_t [GROUPS-1:0] cap_value;
  logic partner_clk;
  link_t partner_r;
  acc_t partner_value;

  assign red_load = (i_ctrl.red_op == RED_LOAD);
  assign red_add = (i_ctrl.red_op == RED_ADD);
  assign red_partner_lo = (i_ctrl.red_op == RED_PLO);
  assign red_partner_add[0] = (i_ctrl.red_op == RED_PADD0);
  assign red_partner_add[1] = (i_ctrl.red_op == RED_PADD1);

  always_comb begin
    for (int j = 0; j < GROUP_LANES; j++) begin
      for (int b = 0; b < BANKS; b++) begin
        red_read_sel[j][b] = (i_ctrl.red_lane == RED_LANE_W'(j)) && (i_ctrl.red_bank == BANK_W'(b));
      end
    end
  end

  // bank read for the captures
  always_comb begin
    red_read = '0;
    for (int g = 0; g < GROUPS; g++) begin
      for (int j = 0; j < GROUP_LANES; j++) begin
        for (int b = 0; b < BANKS; b++) begin
          red_read[g] |= {ACC_W{red_read_sel[j][b]}} & bank_value[g*GROUP_LANES+j][b];
        end
      end
    end
  end

  assign partner_value = {i_cin[PARTNER_HI_W-1:0], partner_r};

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic cap_clk;
    acc_t cap_addend;
    acc_t cap_nxt;
    acc_t cap_r;

    assign cap_en[g] = red_load || red_add || red_partner_add[g];
    assign cap_addend = red_partner_add[g] ? partner_value : red_read[g];
    assign cap_nxt = (red_load ? '0 : cap_r) + cap_addend;

    rp_clk_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (cap_en[g]),
        .i_test_en(1'b0),
        .o_gclk   (cap_clk)
    );

    always_ff @(posedge cap_clk) begin
      cap_r <= cap_nxt;
    end

    assign cap_value[g] = cap_r;
  end

  // partner low word
  rp_clk_gate u_partner_gate (
      .i_clk    (i_clk),
      .i_en     (red_partner_lo),
      .i_test_en(1'b0),
      .o_gclk   (partner_clk)
  );

  always_ff @(posedge partner_clk) begin
    partner_r <= i_cin;
  end

  // REQUANT SOURCE AND MULTIPLY
  logic [LANES-1:0][BANKS-1:0] rq_bank_sel;
  logic [GROUPS-1:0] rq_cap_sel;
  acc_t rq_source;
  rq_prod_t rq_prod_nxt;
  rq_prod_t rq_prod_r;
  logic [RQ_SHIFT_W-1:0] rq_shift_r;
  logic rq_relu_r;
  logic rq_valid_q;
  logic rq_valid_mismatch;
  logic [TMR_COPIES-1:0] unused_rq_valid_copy;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int b = 0; b < BANKS; b++) begin
        rq_bank_sel[l][b] = (i_ctrl.rq_src == RQ_SRC_W'(l)) && (i_ctrl.rq_bank == BANK_W'(b));
      end
    end
    rq_cap_sel[0] = (i_ctrl.rq_src == RQ_SRC_CAP0);
    rq_cap_sel[1] = (i_ctrl.rq_src == RQ_SRC_CAP1);
  end

  always_comb begin
    rq_source = '0;
    for (int l = 0; l < LANES; l++) begin
      for (int b = 0; b < BANKS; b++) begin
        rq_source |= {ACC_W{rq_bank_sel[l][b]}} & bank_value[l][b];
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      rq_source |= {ACC_W{rq_cap_sel[g]}} & cap_value[g];
    end
  end

  assign rq_prod_nxt = RQ_PROD_W'(rq_source * $signed({1'b0, i_coef.mult}));

  always_ff @(posedge i_clk) begin
    rq_prod_r  <= rq_prod_nxt;
    rq_shift_r <= i_coef.shift;
    rq_relu_r  <= i_coef.relu;
  end

  rp_tmr_reg #(
      .WIDTH(1)
  ) u_rq_valid (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (i_ctrl.rq_en),
      .o_q       (rq_valid_q),
      .o_copy    (unused_rq_valid_copy),
      .o_mismatch(rq_valid_mismatch)
  );

  // REQUANT SHIFT, ROUND AND SATURATE
  // Each level carries the last bit shifted out (guard) and the OR of the bits below it
  // (sticky). This avoids a wide mask for the tie test.
  rq_prod_t [RQ_SHIFT_W:0] shift_level;
  logic [RQ_SHIFT_W:0] guard_level;
  logic [RQ_SHIFT_W:0] sticky_level;
  rq_prod_t rq_floor;
  logic rq_round_up;
  logic rq_fits;
  logic signed [CLAMP_W-1:0] rq_clamped;
  logic signed [ROUND_W-1:0] rq_rounded;
  act_t rq_result_nxt;
  logic rq_result_clk;
  act_t rq_result_r;

  assign shift_level[0]  = rq_prod_r;
  assign guard_level[0]  = 1'b0;
  assign sticky_level[0] = 1'b0;

  for (genvar k = 0; k < RQ_SHIFT_W; k++) begin : g_shift
    localparam int DISTANCE = 1 << k;
    rq_prod_t shifted;
    logic below_guard;

    if (DISTANCE > 1) begin : g_below
      assign below_guard = |shift_level[k][DISTANCE-2:0];
    end else begin : g_none
      assign below_guard = 1'b0;
    end

    assign shifted = $signed(shift_level[k]) >>> DISTANCE;
    assign shift_level[k+1] = rq_shift_r[k] ? shifted : shift_level[k];
    assign guard_level[k+1] = rq_shift_r[k] ? shift_level[k][DISTANCE-1] : guard_level[k];
    assign sticky_level[k+1] = sticky_level[k] | (rq_shift_r[k] & (guard_level[k] | below_guard));
  end

  assign rq_floor = shift_level[RQ_SHIFT_W];
  assign rq_round_up = guard_level[RQ_SHIFT_W] & (sticky_level[RQ_SHIFT_W] | rq_floor[0]);

  // Clamp the floor before rounding to keep the adder narrow. A value outside the clamp
  // range saturates whether or not it is rounded.
  assign rq_fits = (&rq_floor[RQ_PROD_W-1:CLAMP_W-1]) | ~(|rq_floor[RQ_PROD_W-1:CLAMP_W-1]);
  assign rq_clamped = rq_fits ? rq_floor[CLAMP_W-1:0]
                              : {rq_floor[RQ_PROD_W-1], {(CLAMP_W - 1) {~rq_floor[RQ_PROD_W-1]}}};
  assign rq_rounded = ROUND_W'(rq_clamped) + ROUND_W'({1'b0, rq_round_up});

  always_comb begin
    if (rq_relu_r) begin
      if (rq_rounded < 0) begin
        rq_result_nxt = '0;
      end else if (rq_rounded > RELU_MAX) begin
        rq_result_nxt = ACT_W'(RELU_MAX);
      end else begin
        rq_result_nxt = rq_rounded[ACT_W-1:0];
      end
    end else begin
      if (rq_rounded < BYTE_MIN) begin
        rq_result_nxt = ACT_W'(BYTE_MIN);
      end else if (rq_rounded > BYTE_MAX) begin
        rq_result_nxt = ACT_W'(BYTE_MAX);
      end else begin
        rq_result_nxt = rq_rounded[ACT_W-1:0];
      end
    end
  end

  rp_clk_gate u_rq_result_gate (
      .i_clk    (i_clk),
      .i_en     (rq_valid_q),
      .i_test_en(1'b0),
      .o_gclk   (rq_result_clk)
  );

  always_ff @(posedge rq_result_clk) begin
    rq_result_r <= rq_result_nxt;
  end

  // FORWARD
  logic  fwd_cap;
  acc_t  fwd_cap_value;
  act_t  fwd_cap_top_byte;
  link_t fwd_cap_top_word;
  link_t fwd_cap_word;
  logic  cout_lo_en;
  logic  cout_hi_en;
  act_t  cout_lo_nxt;
  act_t  cout_hi_nxt;
  logic  cout_lo_clk;
  logic  cout_hi_clk;
  act_t  cout_lo_r;
  act_t  cout_hi_r;

  // capture forward
  assign fwd_cap = i_ctrl.fwd_op[FWD_CAP_BIT];
  assign fwd_cap_value = cap_value[i_ctrl.fwd_op[FWD_GROUP_BIT]];
  assign fwd_cap_top_byte = fwd_cap_value[ACC_W-1:LINK_W];
  assign fwd_cap_top_word = LINK_W'($signed(fwd_cap_top_byte));
  assign fwd_cap_word = i_ctrl.fwd_op[FWD_HIGH_BIT] ? fwd_cap_top_word : fwd_cap_value[LINK_W-1:0];

  // output halves
  assign cout_lo_en = fwd_cap || (i_ctrl.fwd_op == FWD_RQ_LO);
  assign cout_hi_en = fwd_cap || (i_ctrl.fwd_op == FWD_RQ_HI);
  assign cout_lo_nxt = fwd_cap ? fwd_cap_word[ACT_W-1:0] : rq_result_r;
  assign cout_hi_nxt = fwd_cap ? fwd_cap_word[LINK_W-1:ACT_W] : rq_result_r;

  rp_clk_gate u_cout_lo_gate (
      .i_clk    (i_clk),
      .i_en     (cout_lo_en),
      .i_test_en(1'b0),
      .o_gclk   (cout_lo_clk)
  );

  rp_clk_gate u_cout_hi_gate (
      .i_clk    (i_clk),
      .i_en     (cout_hi_en),
      .i_test_en(1'b0),
      .o_gclk   (cout_hi_clk)
  );

  always_ff @(posedge cout_lo_clk) begin
    cout_lo_r <= cout_lo_nxt;
  end

  always_ff @(posedge cout_hi_clk) begin
    cout_hi_r <= cout_hi_nxt;
  end

  assign o_cout = {cout_hi_r, cout_lo_r};
  assign o_tmr_mismatch = acc_mismatch | rq_valid_mismatch;

  // UNUSED
  logic unused_route;
  assign unused_route = ^{i_ctrl.route_n, i_ctrl.route_e, i_ctrl.route_s, i_ctrl.route_w,
                          i_ctrl.route_c};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic past_valid;

  always_ff @(posedge i_clk) begin
    past_valid <= i_rst_n;
  end

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_acc_ctrl_follows_step :
  assert property (past_valid |-> acc_ctrl_q == $past(acc_ctrl_nxt));

  a_rq_valid_follows_step :
  assert property (past_valid |-> rq_valid_q == $past(i_ctrl.rq_en));

  a_pipeline_control_known :
  assert property (!$isunknown({acc_ctrl_q, rq_valid_q}));

  a_mac_sel_onehot0 :
  assert property ($onehot0(mac_sel_dec));

  a_red_read_sel_onehot :
  assert property ($onehot(red_read_sel));

  a_rq_source_sel_onehot0 :
  assert property ($onehot0({rq_bank_sel, rq_cap_sel}));

  a_cap_partner_exclusive :
  assert property (!(red_partner_lo && (|cap_en)));

  for (genvar l = 0; l < LANES; l++) begin : g_bank_en_check
    a_bank_en_onehot0 :
    assert property ($onehot0(bank_en[l]));
  end
`endif

endmodule
