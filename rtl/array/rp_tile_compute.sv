// Compute datapath of one tile, from the operand bytes to the output buffer.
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

  localparam int TMR_COPIES = 3;
  localparam int OPERAND_REGS = DIRS + 1;  // N, E, S, W, compute input
  localparam int REG_C = DIRS;
  localparam int QUAD_PAIRS = 10;
  localparam int QUAD_BYTES = 4;
  localparam int GROUP_SUM_W = PROD_W + $clog2(GROUP_LANES);  // exact sum of four products
  localparam int PARTNER_HI_W = ACC_W - LINK_W;
  localparam int CLAMP_W = 10;  // floor quotient before rounding
  localparam int ROUND_W = CLAMP_W + 1;
  localparam logic signed [ROUND_W-1:0] RELU_MAX = 255;
  localparam logic signed [ROUND_W-1:0] BYTE_MAX = 127;
  localparam logic signed [ROUND_W-1:0] BYTE_MIN = -128;
  localparam int WORD_BYTES = LINK_W / ACT_W;
  localparam int BOOTH_DIGITS = WGT_W / 2;

  // quad operand pairs (A, B) by mac_sel
  // verilog_format: off
  localparam int QUAD_A[QUAD_PAIRS] = '{
      DIR_N, DIR_N, DIR_N, DIR_N, DIR_E, DIR_E, DIR_E, DIR_S, DIR_S, DIR_W
  };
  localparam int QUAD_B[QUAD_PAIRS] = '{
      DIR_E, DIR_S, DIR_W, REG_C, DIR_S, DIR_W, REG_C, DIR_W, REG_C, REG_C
  };
  // verilog_format: on

  typedef logic signed [GROUP_SUM_W-1:0] group_sum_t;
  typedef logic signed [RQ_PROD_W-1:0] rq_prod_t;

  typedef struct packed {
    logic en;
    logic group;
    logic clear;
  } acc_ctrl_t;

  typedef struct packed {
    logic valid;
    logic [OB_BYTE_SEL_W-1:0] dst;
  } rq_ctrl_t;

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

  // Radix-4 Booth on the weight, written out by hand, because the Booth mapping of the
  // synthesis script gives a larger multiplier at this size.
  function automatic prod_t lane_product(input act_t operand, input logic [WGT_W-1:0] weight);
    logic [WGT_W:0] coded;
    prod_t partial;
    prod_t sum;
    coded = {weight, 1'b0};
    sum   = '0;
    for (int k = 0; k < BOOTH_DIGITS; k++) begin
      case (coded[2*k+:3])
        3'b001, 3'b010: partial = prod_t'(operand);
        3'b011:         partial = prod_t'(operand) << 1;
        3'b100:         partial = -(prod_t'(operand) << 1);
        3'b101, 3'b110: partial = -prod_t'(operand);
        default:        partial = '0;
      endcase
      sum += partial << (2 * k);
    end
    return sum;
  endfunction

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      prod_nxt[l] = lane_product(lane_operand[l], i_wgt[l]);
    end
  end

  always_ff @(posedge i_clk) begin
    prod_r <= prod_nxt;
  end

  // ACCUMULATE CONTROL
  acc_ctrl_t acc_ctrl_nxt;
  acc_ctrl_t acc_ctrl_q;
  logic acc_mismatch;
  acc_ctrl_t [TMR_COPIES-1:0] unused_acc_copy;
  logic lane_write;
  logic group_write;

  assign acc_ctrl_nxt.en = i_ctrl.mac_en;
  assign acc_ctrl_nxt.group = i_ctrl.mac_group;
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

  assign lane_write  = acc_ctrl_q.en & ~acc_ctrl_q.group;
  assign group_write = acc_ctrl_q.en & acc_ctrl_q.group;

  // LANE AND GROUP ADDERS
  // A step is either a lane step or a group step, so the group sums borrow the lane adders.
  // In a group step the four adders of a group form a chain, each adding its own product to
  // the sum of the lanes below it, and only the low GROUP_SUM_W bits of the chain are used.
  logic lane_clk;
  acc_t [LANES-1:0] lane_nxt;
  acc_t [LANES-1:0] lane_r;
  group_sum_t [GROUPS-1:0] group_sum;

  for (genvar g = 0; g < GROUPS; g++) begin : g_adders
    localparam int FIRST = g * GROUP_LANES;
    acc_t [GROUP_LANES-1:0] held;
    acc_t [GROUP_LANES-1:0] product;
    group_sum_t [GROUP_LANES-1:0] chain_low;
    acc_t [GROUP_LANES-1:0] sum;

    always_comb begin
      for (int j = 0; j < GROUP_LANES; j++) begin
        held[j] = (acc_ctrl_q.clear || (acc_ctrl_q.group && j == 0)) ? '0 : lane_r[FIRST+j];
        product[j] = ACC_W'($signed(prod_r[FIRST+j]));
      end
    end

    assign chain_low[0] = held[0][GROUP_SUM_W-1:0];

    for (genvar j = 0; j < GROUP_LANES; j++) begin : g_lane
      if (j > 0) begin : g_chain
        assign chain_low[j] = acc_ctrl_q.group ? sum[j-1][GROUP_SUM_W-1:0]
            : held[j][GROUP_SUM_W-1:0];
      end
      assign sum[j] = {held[j][ACC_W-1:GROUP_SUM_W], chain_low[j]} + product[j];
      assign lane_nxt[FIRST+j] = sum[j];
    end

    assign group_sum[g] = sum[GROUP_LANES-1][GROUP_SUM_W-1:0];
  end

  rp_clk_gate u_lane_gate (
      .i_clk    (i_clk),
      .i_en     (lane_write),
      .i_test_en(1'b0),
      .o_gclk   (lane_clk)
  );

  always_ff @(posedge lane_clk) begin
    lane_r <= lane_nxt;
  end

  // CAPTURES AND PARTNER
  logic partner_low;
  logic [GROUPS-1:0] partner_add;
  logic partner_clk;
  link_t partner_r;
  acc_t partner_value;
  acc_t [GROUPS-1:0] cap_value;

  assign partner_low = (i_ctrl.partner_op == PARTNER_LOW);
  assign partner_add[0] = (i_ctrl.partner_op == PARTNER_ADD0);
  assign partner_add[1] = (i_ctrl.partner_op == PARTNER_ADD1);
  assign partner_value = {i_cin[PARTNER_HI_W-1:0], partner_r};

  // A partner add shares the capture adder. When a group accumulate lands in the same cycle
  // it takes the adder and the partner add is lost, so schedules must keep them apart.
  for (genvar g = 0; g < GROUPS; g++) begin : g_capture
    logic cap_en;
    acc_t cap_base;
    acc_t cap_addend;
    logic cap_clk;
    acc_t cap_r;

    assign cap_en = group_write | partner_add[g];
    assign cap_base = (group_write && acc_ctrl_q.clear) ? '0 : cap_r;
    assign cap_addend = group_write ? ACC_W'(group_sum[g]) : partner_value;

    rp_clk_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (cap_en),
        .i_test_en(1'b0),
        .o_gclk   (cap_clk)
    );

    always_ff @(posedge cap_clk) begin
      cap_r <= cap_base + cap_addend;
    end

    assign cap_value[g] = cap_r;
  end

  rp_clk_gate u_partner_gate (
      .i_clk    (i_clk),
      .i_en     (partner_low),
      .i_test_en(1'b0),
      .o_gclk   (partner_clk)
  );

  always_ff @(posedge partner_clk) begin
    partner_r <= i_cin;
  end

  // REQUANT SOURCE AND MULTIPLY
  logic [LANES-1:0] rq_lane_sel;
  logic [GROUPS-1:0] rq_cap_sel;
  acc_t rq_source;
  rq_prod_t rq_prod_nxt;
  rq_ctrl_t rq_ctrl_nxt;
  rq_ctrl_t rq_ctrl_q;
  logic rq_mismatch;
  rq_ctrl_t [TMR_COPIES-1:0] unused_rq_copy;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      rq_lane_sel[l] = (i_ctrl.rq_src == RQ_SRC_W'(l));
    end
    rq_cap_sel[0] = (i_ctrl.rq_src == RQ_SRC_CAP0);
    rq_cap_sel[1] = (i_ctrl.rq_src == RQ_SRC_CAP1);
  end

  always_comb begin
    rq_source = '0;
    for (int l = 0; l < LANES; l++) begin
      rq_source |= {ACC_W{rq_lane_sel[l]}} & lane_r[l];
    end
    for (int g = 0; g < GROUPS; g++) begin
      rq_source |= {ACC_W{rq_cap_sel[g]}} & cap_value[g];
    end
  end

  assign rq_prod_nxt = RQ_PROD_W'(rq_source * $signed({1'b0, i_coef.mult}));

  assign rq_ctrl_nxt.valid = i_ctrl.rq_en;
  assign rq_ctrl_nxt.dst = i_ctrl.rq_dst;

  rp_tmr_reg #(
      .WIDTH($bits(rq_ctrl_t))
  ) u_rq_ctrl (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (rq_ctrl_nxt),
      .o_q       (rq_ctrl_q),
      .o_copy    (unused_rq_copy),
      .o_mismatch(rq_mismatch)
  );

  // REQUANT SHIFT, ROUND AND SATURATE
  // The shift runs from its largest step down, and each step keeps only the bits that can
  // still reach the clamped floor. The bits it drops are compared with the sign into an
  // overflow flag. Each step also carries the last bit shifted out (guard) and the OR of the
  // bits below it (sticky). The first EARLY_STEPS steps run in E behind the multiplier, so the
  // register between E and E+1 holds the narrowed window and its flags, not the product.
  localparam int WINDOW_W = CLAMP_W + (1 << RQ_SHIFT_W) - 1;  // floor bits a shift can reach
  localparam int EARLY_STEPS = 2;
  localparam int LATE_SHIFT_W = RQ_SHIFT_W - EARLY_STEPS;
  localparam int KEPT_W = CLAMP_W + (1 << LATE_SHIFT_W) - 1;

  logic [RQ_SHIFT_W-1:0] step_shift;  // by step, largest distance first
  logic [RQ_SHIFT_W-1:0] step_sign;
  logic [RQ_SHIFT_W:0][WINDOW_W-1:0] shift_level;
  logic [RQ_SHIFT_W:0] over_level;
  logic [RQ_SHIFT_W:0] guard_level;
  logic [RQ_SHIFT_W:0] sticky_level;
  logic [RQ_SHIFT_W:1][WINDOW_W-1:0] step_level;
  logic [RQ_SHIFT_W:1] step_over;
  logic [RQ_SHIFT_W:1] step_guard;
  logic [RQ_SHIFT_W:1] step_sticky;
  logic rq_sign_nxt;
  logic [KEPT_W-1:0] rq_level_r;
  logic rq_over_r;
  logic rq_guard_r;
  logic rq_sticky_r;
  logic rq_sign_r;
  logic [LATE_SHIFT_W-1:0] rq_shift_r;
  logic rq_relu_r;
  logic [CLAMP_W-1:0] rq_floor;
  logic rq_round_up;
  logic rq_fits;
  logic signed [CLAMP_W-1:0] rq_clamped;
  logic signed [ROUND_W-1:0] rq_rounded;
  act_t rq_result;

  assign rq_sign_nxt = rq_prod_nxt[RQ_PROD_W-1];

  always_comb begin
    for (int k = 0; k < RQ_SHIFT_W; k++) begin
      if (k < EARLY_STEPS) begin
        step_shift[k] = i_coef.shift[RQ_SHIFT_W-1-k];
        step_sign[k]  = rq_sign_nxt;
      end else begin
        step_shift[k] = rq_shift_r[RQ_SHIFT_W-1-k];
        step_sign[k]  = rq_sign_r;
      end
    end
  end

  assign shift_level[0]  = WINDOW_W'(rq_prod_nxt);
  assign over_level[0]   = 1'b0;
  assign guard_level[0]  = 1'b0;
  assign sticky_level[0] = 1'b0;

  for (genvar j = 1; j <= RQ_SHIFT_W; j++) begin : g_level
    if (j == EARLY_STEPS) begin : g_registered
      assign shift_level[j]  = WINDOW_W'(rq_level_r);
      assign over_level[j]   = rq_over_r;
      assign guard_level[j]  = rq_guard_r;
      assign sticky_level[j] = rq_sticky_r;
    end else begin : g_direct
      assign shift_level[j]  = step_level[j];
      assign over_level[j]   = step_over[j];
      assign guard_level[j]  = step_guard[j];
      assign sticky_level[j] = step_sticky[j];
    end
  end

  always_ff @(posedge i_clk) begin
    rq_level_r  <= step_level[EARLY_STEPS][KEPT_W-1:0];
    rq_over_r   <= step_over[EARLY_STEPS];
    rq_guard_r  <= step_guard[EARLY_STEPS];
    rq_sticky_r <= step_sticky[EARLY_STEPS];
    rq_sign_r   <= rq_sign_nxt;
    rq_shift_r  <= i_coef.shift[LATE_SHIFT_W-1:0];
    rq_relu_r   <= i_coef.relu;
  end

  for (genvar k = 0; k < RQ_SHIFT_W; k++) begin : g_shift
    localparam int DISTANCE = 1 << (RQ_SHIFT_W - 1 - k);
    localparam int IN_W = CLAMP_W + 2 * DISTANCE - 1;  // bits live before this step
    localparam int OUT_W = CLAMP_W + DISTANCE - 1;  // bits live after it
    logic [IN_W-1:0] live;
    logic [OUT_W-1:0] shifted;
    logic below_guard;
    logic dropped_over;

    assign live = shift_level[k][IN_W-1:0];

    if (DISTANCE > 1) begin : g_below
      assign below_guard = |live[DISTANCE-2:0];
    end else begin : g_none
      assign below_guard = 1'b0;
    end

    assign shifted = live[IN_W-1:DISTANCE];
    assign dropped_over = |(live[IN_W-1:OUT_W] ^{DISTANCE{step_sign[k]}});
    assign step_level[k+1] = WINDOW_W'(step_shift[k] ? shifted : live[OUT_W-1:0]);
    assign step_over[k+1] = over_level[k] | (~step_shift[k] & dropped_over);
    assign step_guard[k+1] = step_shift[k] ? live[DISTANCE-1] : guard_level[k];
    assign step_sticky[k+1] = sticky_level[k] | (step_shift[k] & (guard_level[k] | below_guard));
  end

  assign rq_floor = shift_level[RQ_SHIFT_W][CLAMP_W-1:0];
  assign rq_round_up = guard_level[RQ_SHIFT_W] & (sticky_level[RQ_SHIFT_W] | rq_floor[0]);

  // Clamp the floor before rounding to keep the adder narrow. A value outside the clamp
  // range saturates whether or not it is rounded.
  assign rq_fits = ~over_level[RQ_SHIFT_W] & (rq_floor[CLAMP_W-1] == rq_sign_r);
  assign rq_clamped = rq_fits ? rq_floor : {rq_sign_r, {(CLAMP_W - 1) {~rq_sign_r}}};
  assign rq_rounded = ROUND_W'(rq_clamped) + ROUND_W'({1'b0, rq_round_up});

  always_comb begin
    if (rq_relu_r) begin
      if (rq_rounded < 0) begin
        rq_result = '0;
      end else if (rq_rounded > RELU_MAX) begin
        rq_result = ACT_W'(RELU_MAX);
      end else begin
        rq_result = rq_rounded[ACT_W-1:0];
      end
    end else begin
      if (rq_rounded < BYTE_MIN) begin
        rq_result = ACT_W'(BYTE_MIN);
      end else if (rq_rounded > BYTE_MAX) begin
        rq_result = ACT_W'(BYTE_MAX);
      end else begin
        rq_result = rq_rounded[ACT_W-1:0];
      end
    end
  end

  // OUTPUT BUFFER
  acc_t send_capture;
  act_t send_top_byte;
  link_t send_word;
  logic [OB_WORDS-1:0] send_hit;
  logic [OB_WORDS-1:0][WORD_BYTES-1:0] rq_hit;
  link_t [OB_WORDS-1:0] buffer_word;

  assign send_capture = cap_value[i_ctrl.cap_group];
  assign send_top_byte = send_capture[ACC_W-1:LINK_W];
  assign send_word = i_ctrl.cap_high ? LINK_W'($signed(send_top_byte)) : send_capture[LINK_W-1:0];

  always_comb begin
    for (int w = 0; w < OB_WORDS; w++) begin
      send_hit[w] = i_ctrl.cap_send && (i_ctrl.cap_dst == OB_SEL_W'(w));
      for (int b = 0; b < WORD_BYTES; b++) begin
        rq_hit[w][b] = rq_ctrl_q.valid && (rq_ctrl_q.dst == OB_BYTE_SEL_W'(w * WORD_BYTES + b));
      end
    end
  end

  // The requant byte wins a shared word, and the other byte still takes the send.
  for (genvar w = 0; w < OB_WORDS; w++) begin : g_word
    for (genvar b = 0; b < WORD_BYTES; b++) begin : g_byte
      logic byte_en;
      act_t byte_nxt;
      logic byte_clk;
      act_t byte_r;

      assign byte_en  = rq_hit[w][b] | send_hit[w];
      assign byte_nxt = rq_hit[w][b] ? rq_result : send_word[b*ACT_W+:ACT_W];

      rp_clk_gate u_gate (
          .i_clk    (i_clk),
          .i_en     (byte_en),
          .i_test_en(1'b0),
          .o_gclk   (byte_clk)
      );

      always_ff @(posedge byte_clk) begin
        byte_r <= byte_nxt;
      end

      assign buffer_word[w][b*ACT_W+:ACT_W] = byte_r;
    end
  end

  assign o_cout = buffer_word[i_ctrl.ob_sel];
  assign o_tmr_mismatch = acc_mismatch | rq_mismatch;

  // UNUSED
  logic unused_route;
  assign unused_route = ^{i_ctrl.route_n, i_ctrl.route_e, i_ctrl.route_s, i_ctrl.route_w,
                          i_ctrl.route_c};

  // ASSERTIONS
  if (WGT_W % 2 != 0) begin : g_weight_width_check
    $error("rp_tile_compute: the lane Booth coding needs an even weight width");
  end

`ifndef SYNTHESIS
  // Cleared by a testbench that drives the forbidden partner add on purpose
  bit check_partner_collision = 1'b1;
  logic past_valid;
  logic [OB_WORDS-1:0] rq_word_hit;
  group_sum_t [GROUPS-1:0] product_total;

  always_comb begin
    for (int w = 0; w < OB_WORDS; w++) begin
      rq_word_hit[w] = |rq_hit[w];
    end
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      product_total[g] = '0;
      for (int j = 0; j < GROUP_LANES; j++) begin
        product_total[g] += GROUP_SUM_W'($signed(prod_r[g*GROUP_LANES+j]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    past_valid <= i_rst_n;
  end

  default disable iff (!i_rst_n);

  default clocking @(posedge i_clk);
  endclocking

  a_acc_ctrl_follows_step :
  assert property (past_valid |-> acc_ctrl_q == $past(acc_ctrl_nxt));

  a_rq_ctrl_follows_step :
  assert property (past_valid |-> rq_ctrl_q == $past(rq_ctrl_nxt));

  a_control_cleared_by_reset :
  assert property (disable iff (1'b0) !i_rst_n |=> acc_ctrl_q == '0 && rq_ctrl_q == '0);

  a_step_control_known :
  assert property (!$isunknown(i_ctrl));

  a_pipeline_control_known :
  assert property (!$isunknown({acc_ctrl_q, rq_ctrl_q}));

  a_mac_sel_onehot0 :
  assert property ($onehot0(mac_sel_dec));

  a_rq_source_onehot0 :
  assert property ($onehot0({rq_cap_sel, rq_lane_sel}));

  a_send_word_onehot0 :
  assert property ($onehot0(send_hit));

  a_rq_byte_onehot0 :
  assert property ($onehot0(rq_hit));

  a_group_sum_exact :
  assert property (group_write |-> group_sum == product_total);

  a_no_partner_add_during_group_write :
  assert property (check_partner_collision |-> !(group_write && (|partner_add)));

  c_partner_add_during_group_write :
  cover property (group_write && (|partner_add));

  c_send_meets_requant :
  cover property (|(send_hit & rq_word_hit));
`endif

endmodule
