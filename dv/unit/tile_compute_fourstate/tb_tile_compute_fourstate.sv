module tb_tile_compute_fourstate;

  import rp_pkg::*;
  import rp_sched_pkg::*;

  localparam int SWEEP_ROUNDS = 2;
  localparam int RANDOM_STEPS = 6000;
  localparam int MAX_REPORTS = 12;
  localparam int MAC_MODES = 4;
  localparam int MAC_CODES = 1 << MAC_SEL_W;
  localparam int BUFFER_BYTES = 2 * OB_WORDS;
  localparam int OBSERVE_SLOTS = 4;
  localparam int QUAD_PAIRS = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  sched_ctrl_t ctrl = '0;
  rq_coef_t coef = '0;
  wgt_word_t wgt = '0;
  link_t [DIRS-1:0] in_regs = '0;
  link_t cin = '0;
  link_t cout;
  logic tmr_mismatch;

  always #5 clk = ~clk;

  rp_tile_compute u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_ctrl(ctrl),
      .i_coef(coef),
      .i_wgt(wgt),
      .i_in(in_regs),
      .i_cin(cin),
      .o_cout(cout),
      .o_tmr_mismatch(tmr_mismatch)
  );

  // STEP
  // The registers and weights are flat vectors here, because Icarus 12 stops on a packed
  // array inside a structure.
  typedef struct packed {
    sched_ctrl_t ctrl;
    rq_coef_t coef;
    logic [LANES*WGT_W-1:0] wgt;
    logic [DIRS*LINK_W-1:0] in;
    link_t cin;
  } step_t;

  // MODEL
  // Written from the step semantics of the specification. Every value carries a known flag,
  // because the datapath is unknown after reset until a step writes it.
  logic signed [ACC_W-1:0] lane_acc[LANES];
  logic signed [ACC_W-1:0] capture[GROUPS];
  logic [LINK_W-1:0] partner;
  logic [ACT_W-1:0] buffer[BUFFER_BYTES];
  bit lane_known[LANES];
  bit capture_known[GROUPS];
  bit partner_known;
  bit buffer_known[BUFFER_BYTES];

  bit mac_pending;
  bit mac_pending_group;
  bit mac_pending_clear;
  logic signed [PROD_W-1:0] mac_pending_prod[LANES];
  bit rq_pending;
  int rq_pending_dst;
  logic [ACT_W-1:0] rq_pending_value;
  bit rq_pending_known;

  // quad register pairs, in the order of the specification (0 N, 1 E, 2 S, 3 W, 4 compute)
  function automatic int quad_a(int sel);
    case (sel)
      0, 1, 2, 3: return 0;
      4, 5, 6: return 1;
      7, 8: return 2;
      default: return 3;
    endcase
  endfunction

  function automatic int quad_b(int sel);
    case (sel)
      0: return 1;
      1, 4: return 2;
      2, 5, 7: return 3;
      default: return 4;
    endcase
  endfunction

  // Icarus takes no variable index into a structure member, so fields are copied out first.
  function automatic logic [ACT_W-1:0] operand_byte(step_t s, int index);
    logic [DIRS*LINK_W-1:0] registers;
    link_t word;
    if (index >= OPND_BYTES) return '0;
    registers = s.in;
    word = (index / 2 == DIRS) ? s.cin : registers[LINK_W*(index/2)+:LINK_W];
    return (index % 2 == 1) ? word[15:8] : word[7:0];
  endfunction

  function automatic logic [ACT_W-1:0] lane_operand(step_t s, int lane);
    int sel;
    int register_index;
    sel = int'(s.ctrl.mac_sel);
    case (s.ctrl.mac_mode)
      MODE_BCAST: return operand_byte(s, sel);
      MODE_QUAD: begin
        if (sel >= QUAD_PAIRS) return '0;
        register_index = (lane % 4 < 2) ? quad_a(sel) : quad_b(sel);
        return operand_byte(s, 2 * register_index + lane % 2);
      end
      MODE_OCTET: return operand_byte(s, lane);
      default: return '0;
    endcase
  endfunction

  function automatic logic signed [63:0] round_half_even(logic signed [63:0] value, int shift);
    logic signed [63:0] quotient;
    logic signed [63:0] rest;
    logic signed [63:0] half;
    if (shift == 0) return value;
    quotient = value >>> shift;
    rest = value - (quotient <<< shift);
    half = 64'sd1 <<< (shift - 1);
    if (rest > half || (rest == half && quotient[0])) quotient = quotient + 1;
    return quotient;
  endfunction

  function automatic logic [ACT_W-1:0] requant(logic signed [ACC_W-1:0] x, rq_coef_t c);
    logic signed [63:0] wide;
    logic signed [63:0] y;
    wide = x;
    y = round_half_even(wide * $signed({52'd0, c.mult}), int'(c.shift));
    if (c.relu) begin
      if (y < 0) y = 0;
      if (y > 255) y = 255;
    end else begin
      if (y < -128) y = -128;
      if (y > 127) y = 127;
    end
    return y[ACT_W-1:0];
  endfunction

  function automatic void model_reset();
    for (int l = 0; l < LANES; l++) lane_known[l] = 0;
    for (int g = 0; g < GROUPS; g++) capture_known[g] = 0;
    for (int b = 0; b < BUFFER_BYTES; b++) buffer_known[b] = 0;
    partner_known = 0;
    mac_pending = 0;
    rq_pending = 0;
  endfunction

  // One execution cycle. Reads take the state as held during the step, and writes land at
  // its end.
  function automatic void model_step(step_t s);
    logic signed [ACC_W-1:0] next_lane[LANES];
    logic signed [ACC_W-1:0] next_capture[GROUPS];
    bit next_lane_known[LANES];
    bit next_capture_known[GROUPS];
    logic signed [ACC_W-1:0] sum;
    logic signed [ACC_W-1:0] product;
    logic signed [ACC_W-1:0] source;
    logic [LANES*WGT_W-1:0] weights;
    bit source_known;
    logic [LINK_W-1:0] send;
    int group;
    int src;

    for (int l = 0; l < LANES; l++) begin
      next_lane[l] = lane_acc[l];
      next_lane_known[l] = lane_known[l];
    end
    for (int g = 0; g < GROUPS; g++) begin
      next_capture[g] = capture[g];
      next_capture_known[g] = capture_known[g];
    end

    // accumulate of the previous step
    if (mac_pending && !mac_pending_group) begin
      for (int l = 0; l < LANES; l++) begin
        product = mac_pending_prod[l];
        next_lane[l] = (mac_pending_clear ? '0 : lane_acc[l]) + product;
        next_lane_known[l] = mac_pending_clear || lane_known[l];
      end
    end
    if (mac_pending && mac_pending_group) begin
      for (int g = 0; g < GROUPS; g++) begin
        sum = '0;
        for (int j = 0; j < GROUP_LANES; j++) begin
          product = mac_pending_prod[GROUP_LANES*g+j];
          sum = sum + product;
        end
        next_capture[g] = (mac_pending_clear ? '0 : capture[g]) + sum;
        next_capture_known[g] = mac_pending_clear || capture_known[g];
      end
    end

    // partner, lost under a group accumulate
    if (s.ctrl.partner_op == PARTNER_ADD0 || s.ctrl.partner_op == PARTNER_ADD1) begin
      group = (s.ctrl.partner_op == PARTNER_ADD1) ? 1 : 0;
      if (!(mac_pending && mac_pending_group)) begin
        next_capture[group] = capture[group] + $signed({s.cin[7:0], partner});
        next_capture_known[group] = capture_known[group] && partner_known;
      end
    end
    if (s.ctrl.partner_op == PARTNER_LOW) begin
      partner = s.cin;
      partner_known = 1;
    end

    // capture send, then the requant byte of the previous step over it
    if (s.ctrl.cap_send) begin
      group = int'(s.ctrl.cap_group);
      send = s.ctrl.cap_high ? LINK_W'(capture[group][ACC_W-1:LINK_W]) : capture[group][LINK_W-1:0];
      if (s.ctrl.cap_high) send[LINK_W-1:ACT_W] = {ACT_W{capture[group][ACC_W-1]}};
      buffer[2*s.ctrl.cap_dst] = send[7:0];
      buffer[2*s.ctrl.cap_dst+1] = send[15:8];
      buffer_known[2*s.ctrl.cap_dst] = capture_known[group];
      buffer_known[2*s.ctrl.cap_dst+1] = capture_known[group];
    end
    if (rq_pending) begin
      buffer[rq_pending_dst] = rq_pending_value;
      buffer_known[rq_pending_dst] = rq_pending_known;
    end

    // requant issue
    src = int'(s.ctrl.rq_src);
    source = '0;
    source_known = 1;
    if (src < LANES) begin
      source = lane_acc[src];
      source_known = lane_known[src];
    end else if (src < LANES + GROUPS) begin
      source = capture[src-LANES];
      source_known = capture_known[src-LANES];
    end
    rq_pending = s.ctrl.rq_en;
    rq_pending_dst = int'(s.ctrl.rq_dst);
    rq_pending_value = requant(source, s.coef);
    rq_pending_known = source_known;

    // multiply
    mac_pending = s.ctrl.mac_en;
    mac_pending_group = s.ctrl.mac_group;
    mac_pending_clear = s.ctrl.mac_clear;
    weights = s.wgt;
    for (int l = 0; l < LANES; l++) begin
      mac_pending_prod[l] = $signed({1'b0, lane_operand(s, l)}) * $signed(weights[WGT_W*l+:WGT_W]);
    end

    for (int l = 0; l < LANES; l++) begin
      lane_acc[l]   = next_lane[l];
      lane_known[l] = next_lane_known[l];
    end
    for (int g = 0; g < GROUPS; g++) begin
      capture[g] = next_capture[g];
      capture_known[g] = next_capture_known[g];
    end
  endfunction

  // SCOREBOARD
  int cycle = 0;
  int byte_checks = 0;
  int unknown_bytes = 0;
  int mismatches = 0;
  int reports = 0;
  int mac_codes_run[MAC_MODES][MAC_CODES];
  bit buffer_all_known = 0;
  string phase = "reset";

  function automatic void report(string what, step_t s);
    mismatches++;
    reports++;
    if (reports > MAX_REPORTS) return;
    $display("MISMATCH %s: cycle %0d phase %s ob_sel %0d mode %0d sel %0d", what, cycle, phase,
             s.ctrl.ob_sel, s.ctrl.mac_mode, s.ctrl.mac_sel);
  endfunction

  // Compare the outputs while the step executes. A buffer byte that the model knows must be
  // known on o_cout and equal to the model, and the mismatch flag must be known and low.
  function automatic void check_outputs(step_t s);
    int first;
    logic [ACT_W-1:0] seen;
    if (tmr_mismatch !== 1'b0) report($sformatf("o_tmr_mismatch is %b", tmr_mismatch), s);
    first = 2 * int'(s.ctrl.ob_sel);
    for (int b = 0; b < 2; b++) begin
      seen = cout[ACT_W*b+:ACT_W];
      if (buffer_known[first+b]) begin
        byte_checks++;
        if ($isunknown(seen)) begin
          unknown_bytes++;
          report($sformatf("o_cout byte %0d is %b", b, seen), s);
        end else if (seen !== buffer[first+b]) begin
          report($sformatf("o_cout byte %0d is %h, model %h", b, seen, buffer[first+b]), s);
        end
      end
    end
  endfunction

  // DRIVER
  // A step is driven at the falling edge and executes in the cycle that follows.
  task automatic run_step(step_t s);
    @(negedge clk);
    ctrl = s.ctrl;
    coef = s.coef;
    wgt = s.wgt;
    in_regs = s.in;
    cin = s.cin;
    #1;
    check_outputs(s);
    if (s.ctrl.mac_en) mac_codes_run[s.ctrl.mac_mode][s.ctrl.mac_sel]++;
    model_step(s);
    cycle++;
  endtask

  // STIMULUS
  int unsigned rng_state = 32'h1DE5_0C4B;

  function automatic int unsigned next_random();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int random_below(int limit);
    return int'(next_random() % limit);
  endfunction

  // Random operands and weights, with the control left idle
  function automatic step_t random_data();
    step_t s;
    logic [DIRS*LINK_W-1:0] registers;
    logic [LANES*WGT_W-1:0] weights;
    for (int k = 0; k < DIRS; k++) registers[LINK_W*k+:LINK_W] = LINK_W'(next_random());
    for (int l = 0; l < LANES; l++) weights[WGT_W*l+:WGT_W] = WGT_W'(next_random());
    s = '0;
    s.in = registers;
    s.cin = LINK_W'(next_random());
    s.wgt = weights;
    return s;
  endfunction

  function automatic rq_coef_t random_coef();
    rq_coef_t c;
    c.mult  = RQ_MULT_W'(next_random());
    c.shift = RQ_SHIFT_W'(random_below(24));
    c.relu  = next_random() % 2;
    return c;
  endfunction

  // Buffer words to present, one per step, so that each write is seen in the cycle it
  // becomes visible
  int observe_word[OBSERVE_SLOTS];

  function automatic void observe(int delay, int word);
    observe_word[delay] = word;
  endfunction

  task automatic play(step_t s);
    s.ctrl.ob_sel = OB_SEL_W'(observe_word[0]);
    for (int k = 0; k < OBSERVE_SLOTS - 1; k++) observe_word[k] = observe_word[k+1];
    observe_word[OBSERVE_SLOTS-1] = observe_word[OBSERVE_SLOTS-2];
    run_step(s);
  endtask

  // Lanes, captures, partner and every buffer byte from known values
  task automatic initialise();
    step_t s;
    s = random_data();
    s.ctrl.mac_en = 1'b1;
    s.ctrl.mac_clear = 1'b1;
    s.ctrl.mac_mode = MODE_ZERO;
    play(s);
    s = random_data();
    s.ctrl.mac_en = 1'b1;
    s.ctrl.mac_group = 1'b1;
    s.ctrl.mac_clear = 1'b1;
    s.ctrl.mac_mode = MODE_OCTET;
    s.ctrl.partner_op = PARTNER_LOW;
    play(s);
    play('0);
    for (int w = 0; w < OB_WORDS; w++) begin
      s = '0;
      s.ctrl.cap_send = 1'b1;
      s.ctrl.cap_group = w % 2;
      s.ctrl.cap_dst = OB_SEL_W'(w);
      observe(1, w);
      play(s);
    end
    play('0);
  endtask

  // One lane step and one group step with the given operand selection. Every lane goes to
  // its own buffer byte through the requantizer, and both halves of both captures are sent.
  task automatic sweep_code(int mode, int sel);
    step_t s;
    s = random_data();
    s.ctrl.mac_en = 1'b1;
    s.ctrl.mac_clear = 1'b1;
    s.ctrl.mac_mode = 2'(mode);
    s.ctrl.mac_sel = MAC_SEL_W'(sel);
    play(s);
    s = random_data();
    s.ctrl.mac_en = 1'b1;
    s.ctrl.mac_group = 1'b1;
    s.ctrl.mac_clear = 1'b1;
    s.ctrl.mac_mode = 2'(mode);
    s.ctrl.mac_sel = MAC_SEL_W'(sel);
    play(s);
    for (int l = 0; l < LANES; l++) begin
      s = random_data();
      s.ctrl.rq_en = 1'b1;
      s.ctrl.rq_src = RQ_SRC_W'(l);
      s.ctrl.rq_dst = OB_BYTE_SEL_W'(l);
      s.coef = random_coef();
      observe(2, l / 2);
      play(s);
    end
    play('0);
    for (int k = 0; k < 2 * GROUPS; k++) begin
      s = random_data();
      s.ctrl.cap_send = 1'b1;
      s.ctrl.cap_group = k / 2;
      s.ctrl.cap_high = k % 2;
      s.ctrl.cap_dst = OB_SEL_W'(k);
      observe(1, k);
      play(s);
    end
    play('0);
    play('0);
  endtask

  // Any legal step. A partner add never meets a landing group accumulate.
  task automatic random_step(bit group_landing);
    step_t s;
    s = random_data();
    s.ctrl.mac_en = next_random() % 4 != 0;
    s.ctrl.mac_group = next_random() % 3 == 0;
    s.ctrl.mac_clear = next_random() % 5 == 0;
    s.ctrl.mac_mode = 2'(next_random());
    s.ctrl.mac_sel = MAC_SEL_W'(next_random());
    s.ctrl.partner_op = 2'(next_random());
    if (group_landing && s.ctrl.partner_op != PARTNER_LOW) s.ctrl.partner_op = PARTNER_NONE;
    s.ctrl.rq_en = next_random() % 2;
    s.ctrl.rq_src = RQ_SRC_W'(next_random());
    s.ctrl.rq_dst = OB_BYTE_SEL_W'(next_random());
    s.coef = random_coef();
    s.ctrl.cap_send = next_random() % 4 == 0;
    s.ctrl.cap_group = next_random() % 2;
    s.ctrl.cap_high = next_random() % 2;
    s.ctrl.cap_dst = OB_SEL_W'(next_random());
    observe(0, random_below(OB_WORDS));
    play(s);
  endtask

  // TEST
  bit group_landing;
  int codes_missed;

  initial begin
    for (int k = 0; k < OBSERVE_SLOTS; k++) observe_word[k] = 0;
    for (int m = 0; m < MAC_MODES; m++) for (int c = 0; c < MAC_CODES; c++) mac_codes_run[m][c] = 0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    phase = "initialise";
    initialise();
    buffer_all_known = 1;
    for (int b = 0; b < BUFFER_BYTES; b++) buffer_all_known &= buffer_known[b];
    if (!buffer_all_known) begin
      mismatches++;
      $display("MISMATCH the initialisation left part of the buffer unknown");
    end

    phase = "sweep";
    for (int round = 0; round < SWEEP_ROUNDS; round++) begin
      for (int mode = 0; mode < MAC_MODES; mode++) begin
        for (int sel = 0; sel < MAC_CODES; sel++) sweep_code(mode, sel);
      end
    end

    phase = "random";
    group_landing = 0;
    for (int n = 0; n < RANDOM_STEPS; n++) begin
      random_step(group_landing);
      group_landing = ctrl.mac_en && ctrl.mac_group;
    end

    codes_missed = 0;
    for (int m = 0; m < MAC_MODES; m++) begin
      for (int c = 0; c < MAC_CODES; c++) if (mac_codes_run[m][c] == 0) codes_missed++;
    end

    $display("checks: %0d buffer bytes compared, %0d unknown, %0d mismatches, %0d cycles",
             byte_checks, unknown_bytes, mismatches, cycle);
    $display("mac_mode and mac_sel codes never run: %0d of %0d", codes_missed,
             MAC_MODES * MAC_CODES);
    if (mismatches != 0 || codes_missed != 0 || byte_checks < 2 * cycle - 2 * 16) begin
      $display("FAIL");
      $fatal(1, "tb_tile_compute_fourstate failed");
    end
    $display("PASS");
    $finish;
  end

  initial begin
    #10_000_000;
    $display("FAIL: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
