module tb_tile_compute;

  import rp_pkg::*;
  import rp_sched_pkg::*;
  import rp_compute_model_pkg::*;

  localparam int MAX_CYCLES = 200000;
  localparam int MAX_REPORTS = 12;
  localparam int HISTORY = 3;
  localparam int RANDOM_CYCLES = 2000;
  localparam int unsigned SEEDS[3] = '{32'h0000_1234, 32'h00C0_FFEE, 32'h5EED_0003};
  localparam int unsigned COLLISION_SEED = 32'h0BAD_5EED;
  localparam int SWEEP_EDGES[4] = '{128, 256, 512, 1024};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  sched_ctrl_t ctrl;
  rq_coef_t coef;
  wgt_word_t wgt;
  link_t [DIRS-1:0] in_regs;
  link_t cin;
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

  // SCOREBOARD
  compute_model model;
  compute_step_t cur;
  compute_step_t history[$];
  int cycle = 0;
  bit checking = 0;
  int checks = 0;
  int partial_checks = 0;
  int mismatches = 0;
  int section_mismatches = 0;
  int sections_passed = 0;
  int sections_failed = 0;
  string section = "reset";
  string failed_sections[$];
  int unsigned rng_state;
  int view_word = 0;

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("FAIL: watchdog expired after %0d cycles in section %s", MAX_CYCLES, section);
    $fatal(1, "watchdog");
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic string step_text(compute_step_t s);
    return $sformatf(
        {
          "ob=%0d | mac en=%0d grp=%0d clr=%0d mode=%0d sel=%0d | partner=%0d | ",
          "rq en=%0d src=%0d dst=%0d mult=%0d shift=%0d relu=%0d | ",
          "send=%0d grp=%0d high=%0d dst=%0d | wgt=%h in=%h cin=%h"
        },
        s.ctrl.ob_sel,
        s.ctrl.mac_en,
        s.ctrl.mac_group,
        s.ctrl.mac_clear,
        s.ctrl.mac_mode,
        s.ctrl.mac_sel,
        s.ctrl.partner_op,
        s.ctrl.rq_en,
        s.ctrl.rq_src,
        s.ctrl.rq_dst,
        s.coef.mult,
        s.coef.shift,
        s.coef.relu,
        s.ctrl.cap_send,
        s.ctrl.cap_group,
        s.ctrl.cap_high,
        s.ctrl.cap_dst,
        s.wgt,
        s.in,
        s.cin
    );
  endfunction

  function automatic void report_mismatch(string what, logic [15:0] expected, logic [15:0] seen,
                                          compute_step_t s);
    mismatches++;
    section_mismatches++;
    if (section_mismatches > MAX_REPORTS) return;
    $display("MISMATCH %s cycle %0d section %s: expected %h seen %h", what, cycle, section,
             expected, seen);
    foreach (history[i]) $display("  step E-%0d: %s", history.size() - i, step_text(history[i]));
    $display("  step E:   %s", step_text(s));
  endfunction

  // Drive a step at the falling edge and compare o_cout while it executes. Only bytes the
  // model knows are compared, because the buffer is unknown until a schedule writes it.
  task automatic run_step(compute_step_t s, bit in_reset, int upset_copy);
    logic [15:0] expected;
    logic [15:0] known;
    @(negedge clk);
    rst_n = ~in_reset;
    ctrl = s.ctrl;
    coef = s.coef;
    wgt = s.wgt;
    in_regs = s.in;
    cin = s.cin;
    if (upset_copy == 1) u_dut.u_acc_ctrl.copy1_r = ~u_dut.u_acc_ctrl.copy1_r;
    if (upset_copy == 2) u_dut.u_rq_ctrl.copy2_r = ~u_dut.u_rq_ctrl.copy2_r;
    expected = model.cout(s);
    known = model.cout_known(s);
    #1;
    if (checking && !in_reset) begin
      if (known == 16'hFFFF) checks++;
      else if (known != 16'h0000) partial_checks++;
      if (((cout ^ expected) & known) != 16'h0000) report_mismatch("o_cout", expected, cout, s);
      if (tmr_mismatch !== (upset_copy != 0))
        report_mismatch("o_tmr_mismatch", 16'(upset_copy != 0), 16'(tmr_mismatch), s);
    end
    if (in_reset) model.reset();
    else model.step(s);
    history.push_back(s);
    if (history.size() > HISTORY) void'(history.pop_front());
  endtask

  // STEP QUEUE
  // Tests queue steps and hand-worked values, and one loop plays them, to keep the build small.
  typedef enum int {
    ITEM_STEP,
    ITEM_RESET,
    ITEM_UPSET,
    ITEM_CHECK,
    ITEM_CHECK_LOST,
    ITEM_COLLISIONS
  } item_kind_e;

  typedef struct {
    item_kind_e kind;
    compute_step_t step;
    int index;
    logic [15:0] expected;
    string label;
  } queued_t;

  queued_t queued[$];

  function automatic void clear_step();
    cur.ctrl = '0;
    cur.coef = '0;
    cur.ctrl.ob_sel = OB_SEL_W'(view_word);
    view_word = (view_word + 1) % OB_WORDS;
  endfunction

  function automatic void go(int idle_after = 0);
    queued.push_back('{ITEM_STEP, cur, 0, 16'h0, ""});
    clear_step();
    repeat (idle_after) begin
      queued.push_back('{ITEM_STEP, cur, 0, 16'h0, ""});
      clear_step();
    end
  endfunction

  function automatic void idle(int count);
    clear_step();
    repeat (count) begin
      queued.push_back('{ITEM_STEP, cur, 0, 16'h0, ""});
      clear_step();
    end
  endfunction

  // Step in execution while reset is low
  function automatic void go_in_reset();
    queued.push_back('{ITEM_RESET, cur, 0, 16'h0, ""});
    clear_step();
  endfunction

  // Step in execution with one copy of a triplicated control register flipped
  function automatic void go_upset(int copy);
    queued.push_back('{ITEM_UPSET, cur, copy, 16'h0, ""});
    clear_step();
  endfunction

  // Hand-worked buffer word, compared with the model at this point of the queue. The next
  // step presents the word, so the design is compared with the same value.
  function automatic void check_buffer(int word, logic [15:0] expected, string label);
    queued.push_back('{ITEM_CHECK, cur, word, expected, label});
    cur.ctrl.ob_sel = OB_SEL_W'(word);
  endfunction

  function automatic void check_lost(int count, string label);
    queued.push_back('{ITEM_CHECK_LOST, cur, count, 16'h0, label});
  endfunction

  function automatic void allow_collisions(bit allow);
    queued.push_back('{ITEM_COLLISIONS, cur, int'(allow), 16'h0, ""});
  endfunction

  function automatic void compare_model(int word, logic [15:0] expected, string label);
    checks++;
    if (model.buffer_known[word] != 2'b11 || model.buffer[word] !== expected) begin
      mismatches++;
      section_mismatches++;
      $display("MODEL %s section %s: hand value %h, model %h (known %b)", label, section, expected,
               model.buffer[word], model.buffer_known[word]);
    end
  endfunction

  task automatic flush();
    queued_t item;
    while (queued.size() != 0) begin
      item = queued.pop_front();
      case (item.kind)
        ITEM_STEP: run_step(item.step, 1'b0, 0);
        ITEM_RESET: run_step(item.step, 1'b1, 0);
        ITEM_UPSET: run_step(item.step, 1'b0, item.index);
        ITEM_CHECK: compare_model(item.index, item.expected, item.label);
        ITEM_CHECK_LOST: begin
          checks++;
          if (model.partner_adds_lost != item.index) begin
            mismatches++;
            section_mismatches++;
            $display("MODEL %s section %s: %0d partner adds lost, model %0d", item.label, section,
                     item.index, model.partner_adds_lost);
          end
        end
        default: u_dut.check_partner_collision = (item.index == 0);
      endcase
    end
  endtask

  // STEP FIELDS
  function automatic void set_mac(mac_mode_e mode, int sel, bit group, bit clear);
    cur.ctrl.mac_en = 1'b1;
    cur.ctrl.mac_mode = mode;
    cur.ctrl.mac_sel = MAC_SEL_W'(sel);
    cur.ctrl.mac_group = group;
    cur.ctrl.mac_clear = clear;
  endfunction

  function automatic void set_partner(partner_op_e op, logic [15:0] value);
    cur.ctrl.partner_op = op;
    cur.cin = value;
  endfunction

  function automatic void set_rq(int src, int mult, int shift, bit relu, int dst);
    cur.ctrl.rq_en  = 1'b1;
    cur.ctrl.rq_src = RQ_SRC_W'(src);
    cur.ctrl.rq_dst = OB_BYTE_SEL_W'(dst);
    cur.coef.mult   = RQ_MULT_W'(mult);
    cur.coef.shift  = RQ_SHIFT_W'(shift);
    cur.coef.relu   = relu;
  endfunction

  function automatic void set_send(int group, bit high, int dst);
    cur.ctrl.cap_send  = 1'b1;
    cur.ctrl.cap_group = group[0];
    cur.ctrl.cap_high  = high;
    cur.ctrl.cap_dst   = OB_SEL_W'(dst);
  endfunction

  function automatic void set_weights(int w0, int w1, int w2, int w3, int w4, int w5, int w6,
                                      int w7);
    int w[LANES];
    w = '{w0, w1, w2, w3, w4, w5, w6, w7};
    foreach (w[l]) cur.wgt[l] = WGT_W'(w[l]);
  endfunction

  function automatic void set_all_weights(int value);
    for (int l = 0; l < LANES; l++) cur.wgt[l] = WGT_W'(value);
  endfunction

  function automatic void set_operands(logic [OPND_BYTES-1:0][7:0] bytes);
    for (int k = 0; k < DIRS; k++) cur.in[k] = {bytes[2*k+1], bytes[2*k]};
    cur.cin = {bytes[9], bytes[8]};
  endfunction

  // SECTIONS
  function automatic void begin_section(string name);
    section = name;
    section_mismatches = 0;
  endfunction

  task automatic end_section();
    flush();
    if (section_mismatches == 0) begin
      sections_passed++;
      $display("section %-32s PASS", section);
    end else begin
      sections_failed++;
      failed_sections.push_back(section);
      $display("section %-32s FAIL (%0d mismatches)", section, section_mismatches);
    end
  endtask

  // OBSERVATION
  function automatic void show_buffer();
    for (int w = 0; w < OB_WORDS; w++) begin
      cur.ctrl.ob_sel = OB_SEL_W'(w);
      go();
    end
  endfunction

  // Lane l goes to buffer byte l through the requantizer
  function automatic void observe_lanes(int mult, int shift, bit relu);
    for (int l = 0; l < LANES; l++) begin
      set_rq(l, mult, shift, relu, l);
      go();
    end
    idle(1);
    show_buffer();
  endfunction

  // Low and high words of both captures, in buffer words 0 to 3
  function automatic void observe_captures();
    for (int k = 0; k < 4; k++) begin
      set_send(k / 2, k[0], k);
      go();
    end
    show_buffer();
  endfunction

  // Exact capture values: a cleared group sum, then the partner path
  function automatic void load_captures(int value0, int value1);
    logic [23:0] v0, v1;
    v0 = 24'(value0);
    v1 = 24'(value1);
    set_mac(MODE_ZERO, 0, 1'b1, 1'b1);
    go(1);
    set_partner(PARTNER_LOW, v0[15:0]);
    go();
    set_partner(PARTNER_ADD0, {8'h00, v0[23:16]});
    go();
    set_partner(PARTNER_LOW, v1[15:0]);
    go();
    set_partner(PARTNER_ADD1, {8'h00, v1[23:16]});
    go();
  endfunction

  // Requant of capture 0 into both bytes of one word, checked against a hand-worked byte
  int requant_word = 0;

  function automatic void requant_case(int x, int mult, int shift, bit relu, logic [7:0] expected,
                                       string label);
    load_captures(x, -x);
    set_rq(int'(RQ_SRC_CAP0), mult, shift, relu, 2 * requant_word);
    go();
    set_rq(int'(RQ_SRC_CAP0), mult, shift, relu, 2 * requant_word + 1);
    go(1);
    check_buffer(requant_word, {expected, expected}, label);
    go();
    requant_word = (requant_word + 1) % OB_WORDS;
  endfunction

  // Fill every buffer word with one capture send
  function automatic void fill_buffer(int group, bit high);
    for (int w = 0; w < OB_WORDS; w++) begin
      set_send(group, high, w);
      go();
    end
  endfunction

  // TESTS
  logic [OPND_BYTES-1:0][7:0] pattern_bytes;

  task automatic test_operand_modes();
    pattern_bytes = {8'hAA, 8'h99, 8'h88, 8'h77, 8'h66, 8'h55, 8'h44, 8'h33, 8'h22, 8'h11};

    // weight 1 and ReLU requant give every lane operand byte exactly
    begin_section("broadcast");
    set_operands(pattern_bytes);
    set_all_weights(1);
    for (int sel = 0; sel < 16; sel++) begin
      set_mac(MODE_BCAST, sel, 1'b0, 1'b1);
      go(1);
      observe_lanes(1, 0, 1'b1);
      if (sel == 3) check_buffer(2, 16'h4444, "bcast sel 3");
      if (sel == 9) check_buffer(0, 16'hAAAA, "bcast sel 9");
      if (sel == 12) check_buffer(3, 16'h0000, "bcast sel 12");
      go();
    end
    end_section();

    begin_section("quad");
    for (int sel = 0; sel < 16; sel++) begin
      set_mac(MODE_QUAD, sel, 1'b0, 1'b1);
      go(1);
      observe_lanes(1, 0, 1'b1);
      if (sel == 6) begin
        check_buffer(2, 16'h4433, "quad pair 6 lanes 4 and 5");
        go();
        check_buffer(3, 16'hAA99, "quad pair 6 lanes 6 and 7");
      end
      if (sel == 0) check_buffer(1, 16'h4433, "quad pair 0 lanes 2 and 3");
      if (sel == 10) check_buffer(1, 16'h0000, "quad pair 10");
      go();
    end
    end_section();

    begin_section("octet and zero");
    for (int sel = 0; sel < 16; sel += 5) begin
      set_mac(MODE_OCTET, sel, 1'b0, 1'b1);
      go(1);
      observe_lanes(1, 0, 1'b1);
    end
    check_buffer(3, 16'h8877, "octet lanes 6 and 7");
    go();
    check_buffer(0, 16'h2211, "octet lanes 0 and 1");
    go();
    for (int sel = 0; sel < 16; sel += 3) begin
      set_mac(MODE_ZERO, sel, 1'b0, 1'b1);
      go(1);
      observe_lanes(1, 0, 1'b1);
    end
    check_buffer(1, 16'h0000, "zero");
    go();
    end_section();

    // signed weights, seen through the exact group sums
    begin_section("group sums by mode");
    set_weights(31, -32, 1, -1, 17, -7, 5, -19);
    for (int mode = 0; mode < 4; mode++)
      for (int sel = 0; sel < 16; sel += (mode == 2) ? 7 : 1) begin
        set_mac(mac_mode_e'(mode), sel, 1'b1, 1'b1);
        go(1);
        observe_captures();
        if (mode == 2 && sel == 0) begin
          check_buffer(0, 16'hFDBE, "octet group 0");
          go();
          check_buffer(1, 16'hFFFF, "octet group 0 high");
          go();
          check_buffer(2, 16'hFB16, "octet group 1");
          go();
        end
        if (mode == 1 && sel == 6) begin
          check_buffer(0, 16'(-612), "quad pair 6 group 0");
          go();
          check_buffer(2, 16'(-2074), "quad pair 6 group 1");
          go();
        end
      end
    end_section();

    begin_section("operand extremes");
    for (int trial = 0; trial < 8; trial++) begin
      for (int b = 0; b < OPND_BYTES; b++) pattern_bytes[b] = (trial[0] ^ b[0]) ? 8'hFF : 8'h00;
      if (trial >= 4) pattern_bytes = {OPND_BYTES{8'hFF}};
      set_operands(pattern_bytes);
      set_all_weights(trial[1] ? 31 : -32);
      set_mac(mac_mode_e'(trial % 3), trial + 1, 1'b0, 1'b1);
      go();
      set_mac(mac_mode_e'(trial % 3), trial + 1, 1'b1, 1'b1);
      go(1);
      observe_lanes(1, 6, 1'b0);
      observe_captures();
    end
    set_operands({OPND_BYTES{8'hFF}});
    set_all_weights(-32);
    set_mac(MODE_OCTET, 0, 1'b1, 1'b1);
    go(1);
    observe_captures();
    check_buffer(0, 16'h8080, "four products of -8160");
    go();
    check_buffer(1, 16'hFFFF, "four products of -8160 high");
    go();
    set_all_weights(31);
    set_mac(MODE_OCTET, 0, 1'b1, 1'b1);
    go(1);
    observe_captures();
    check_buffer(2, 16'h7B84, "four products of 7905");
    go();
    end_section();
  endtask

  task automatic test_lane_accumulate();
    begin_section("lane accumulate");
    pattern_bytes = {8'h0A, 8'h09, 8'h08, 8'h07, 8'h06, 8'h05, 8'h04, 8'h03, 8'h02, 8'h01};
    set_operands(pattern_bytes);
    set_weights(3, -3, 7, -7, 31, -32, 1, -1);
    // clear on the first step, then back-to-back adds
    set_mac(MODE_OCTET, 0, 1'b0, 1'b1);
    go();
    set_mac(MODE_OCTET, 0, 1'b0, 1'b0);
    go();
    set_mac(MODE_OCTET, 0, 1'b0, 1'b0);
    go(1);
    observe_lanes(1, 0, 1'b0);
    check_buffer(0, 16'hEE09, "lanes 0 and 1 after three steps");
    go();
    check_buffer(1, 16'hAC3F, "lanes 2 and 3");
    go();
    check_buffer(2, 16'h807F, "lanes 4 and 5 saturated");
    go();
    check_buffer(3, 16'hE815, "lanes 6 and 7");
    go();
    observe_lanes(1, 3, 1'b0);
    check_buffer(2, 16'hB83A, "lanes 4 and 5 over 8");
    go();

    // group steps leave the lane accumulators alone
    set_mac(MODE_BCAST, 2, 1'b1, 1'b1);
    go();
    set_mac(MODE_BCAST, 2, 1'b1, 1'b0);
    go(1);
    observe_lanes(1, 0, 1'b0);
    check_buffer(1, 16'hAC3F, "lanes 2 and 3 after group steps");
    go();

    // a lane read in E+1 still holds the old value, from E+2 it holds the new one
    set_all_weights(1);
    set_mac(MODE_BCAST, 0, 1'b0, 1'b1);
    go();
    set_rq(0, 1, 0, 1'b0, 0);
    go();
    set_rq(0, 1, 0, 1'b0, 1);
    go(1);
    check_buffer(0, 16'h0109, "E+1 old, E+2 new");
    go();

    // a clear in the middle of a run restarts the sum
    for (int i = 0; i < 6; i++) begin
      set_mac(MODE_OCTET, 0, 1'b0, i == 0 || i == 3);
      go();
    end
    idle(1);
    observe_lanes(1, 0, 1'b0);
    check_buffer(1, 16'h0C09, "lanes 2 and 3 after the second clear");
    go();

    // mac_en low leaves every accumulator alone
    cur.ctrl.mac_group = 1'b0;
    cur.ctrl.mac_clear = 1'b1;
    cur.ctrl.mac_mode  = MODE_OCTET;
    go(1);
    observe_lanes(1, 0, 1'b0);
    check_buffer(1, 16'h0C09, "lanes kept without mac_en");
    go();
    end_section();

    begin_section("lane wrap");
    set_operands({OPND_BYTES{8'hFF}});
    set_all_weights(31);
    set_mac(MODE_OCTET, 0, 1'b0, 1'b1);
    go();
    for (int i = 1; i < 1100; i++) begin
      set_mac(mac_mode_e'(i % 3), i % 10, 1'b0, 1'b0);
      go();
    end
    idle(1);
    observe_lanes(1, 16, 1'b0);
    check_buffer(0, 16'h8585, "lanes 0 and 1 wrapped, top byte");
    go();
    observe_lanes(4095, 31, 1'b0);
    observe_lanes(1, 0, 1'b1);
    end_section();
  endtask

  task automatic test_group_accumulate();
    begin_section("group accumulate");
    pattern_bytes = {8'hC8, 8'h64, 8'hFF, 8'h80, 8'h7F, 8'h01, 8'hFE, 8'h40, 8'h20, 8'h10};
    set_operands(pattern_bytes);
    set_weights(-32, 31, -5, 9, 31, -32, -1, 12);
    // group 0 is 0x10*-32 + 0x20*31 + 0x40*-5 + 0xFE*9 and group 1 is 0x01*31 + 0x7F*-32 +
    // 0x80*-1 + 0xFF*12
    set_mac(MODE_OCTET, 0, 1'b1, 1'b1);
    go(1);
    observe_captures();
    check_buffer(0, 16'd2446, "group 0 sum");
    go();
    check_buffer(2, 16'(-1101), "group 1 sum");
    go();
    check_buffer(3, 16'hFFFF, "group 1 sum high");
    go();
    // clear on the first step, then adds back to back
    set_mac(MODE_OCTET, 0, 1'b1, 1'b1);
    go();
    set_mac(MODE_OCTET, 0, 1'b1, 1'b0);
    go();
    set_mac(MODE_OCTET, 0, 1'b1, 1'b0);
    go(1);
    observe_captures();
    check_buffer(0, 16'd7338, "group 0 after three steps");
    go();
    check_buffer(2, 16'(-3303), "group 1 after three steps");
    go();
    // captures are not written by lane steps
    set_mac(MODE_OCTET, 0, 1'b0, 1'b1);
    go(1);
    observe_captures();
    check_buffer(0, 16'd7338, "group 0 kept over a lane step");
    go();

    // a send in E+1 still sees the old sum, from E+2 the new one
    set_mac(MODE_OCTET, 0, 1'b1, 1'b1);
    go();
    set_send(0, 1'b0, 1);
    go();
    set_send(0, 1'b0, 2);
    go();
    check_buffer(1, 16'd7338, "send in E+1");
    go();
    check_buffer(2, 16'd2446, "send in E+2");
    go();
    end_section();

    begin_section("group wrap");
    set_operands({OPND_BYTES{8'hFF}});
    set_all_weights(31);
    set_mac(MODE_OCTET, 0, 1'b1, 1'b1);
    go();
    for (int i = 1; i < 300; i++) begin
      set_mac(MODE_BCAST, i % 10, 1'b1, 1'b0);
      go();
    end
    idle(1);
    observe_captures();
    check_buffer(0, 16'hBEB0, "group 0 wrapped low");
    go();
    check_buffer(1, 16'hFF90, "group 0 wrapped high");
    go();
    set_all_weights(-32);
    set_mac(MODE_OCTET, 0, 1'b1, 1'b1);
    go();
    for (int i = 1; i < 300; i++) begin
      set_mac(MODE_QUAD, i % 10, 1'b1, 1'b0);
      go();
    end
    idle(1);
    observe_captures();
    check_buffer(2, 16'h9600, "group 1 wrapped low");
    go();
    check_buffer(3, 16'h006A, "group 1 wrapped high");
    go();
    end_section();
  endtask

  task automatic test_partner();
    begin_section("partner");
    load_captures(0, 0);
    set_partner(PARTNER_LOW, 16'hBEEF);
    go();
    set_partner(PARTNER_ADD0, 16'h1280);
    go();
    set_partner(PARTNER_ADD1, 16'h00FF);
    go();
    observe_captures();
    check_buffer(0, 16'hBEEF, "partner add 0 low");
    go();
    check_buffer(1, 16'hFF80, "partner add 0 high");
    go();
    check_buffer(3, 16'hFFFF, "partner add 1 high");
    go();

    // partial onto a group sum, then a second partial onto the result
    set_operands({8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h03, 8'h02});
    set_all_weights(7);
    set_mac(MODE_OCTET, 0, 1'b1, 1'b1);
    go(1);
    set_partner(PARTNER_LOW, 16'h0001);
    go();
    set_partner(PARTNER_ADD0, 16'hFFFF);
    go();
    set_partner(PARTNER_ADD1, 16'h7FFE);
    go();
    set_partner(PARTNER_LOW, 16'h5555);
    go();
    set_partner(PARTNER_ADD1, 16'h0080);
    go();
    set_partner(PARTNER_ADD0, 16'h0000);
    go();
    observe_captures();
    check_buffer(0, 16'h5579, "group 0 plus two partials");
    go();
    check_buffer(1, 16'hFFFF, "group 0 plus two partials high");
    go();

    // a partner add is visible to a send in the next step
    set_partner(PARTNER_LOW, 16'h0010);
    go();
    set_partner(PARTNER_ADD1, 16'h0000);
    go();
    set_send(1, 1'b0, 3);
    go();
    check_buffer(3, 16'h5566, "partner add seen in E+1");
    go();

    // the partner register holds across other steps
    load_captures(0, 0);
    set_partner(PARTNER_LOW, 16'h0001);
    go();
    set_mac(MODE_OCTET, 0, 1'b0, 1'b1);
    go(2);
    set_partner(PARTNER_ADD1, 16'h0000);
    go();
    set_send(1, 1'b0, 2);
    go();
    check_buffer(2, 16'h0001, "partner held");
    go();
    end_section();

    begin_section("capture sign extension");
    load_captures('h800000, 'h7F0000);
    observe_captures();
    check_buffer(1, 16'hFF80, "capture 0 high");
    go();
    check_buffer(3, 16'h007F, "capture 1 high");
    go();
    load_captures('hFFFFFF, 'h00FFFF);
    observe_captures();
    check_buffer(1, 16'hFFFF, "capture 0 high all ones");
    go();
    check_buffer(3, 16'h0000, "capture 1 high zero");
    go();
    load_captures('h123456, 'hEDCBA9);
    observe_captures();
    check_buffer(0, 16'h3456, "capture 0 low");
    go();
    check_buffer(1, 16'h0012, "capture 0 high positive");
    go();
    check_buffer(3, 16'hFFED, "capture 1 high negative");
    go();
    end_section();
  endtask

  // A partner add that meets a group accumulate is lost
  task automatic test_partner_collision();
    int lost;
    begin_section("partner meets group accumulate");
    lost = model.partner_adds_lost;
    set_operands({8'h00, 8'h00, 8'h08, 8'h07, 8'h06, 8'h05, 8'h04, 8'h03, 8'h02, 8'h01});
    set_all_weights(1);
    for (int g = 0; g < GROUPS; g++) begin
      load_captures(1000, 2000);
      set_partner(PARTNER_LOW, 16'h0005);
      go();
      set_mac(MODE_OCTET, 0, 1'b1, 1'b1);
      go();
      allow_collisions(1'b1);
      set_partner(g == 0 ? PARTNER_ADD0 : PARTNER_ADD1, 16'h0000);
      go();
      // keep the check off until the edge that closes the colliding cycle
      idle(1);
      allow_collisions(1'b0);
      observe_captures();
      check_buffer(0, 16'd10, "group 0 sum wins");
      go();
      check_buffer(2, 16'd26, "group 1 sum wins");
      go();
    end
    check_lost(lost + 2, "two partner adds lost");

    // legal neighbours: a partner add in the group step itself and two steps after it
    load_captures(1000, 2000);
    set_partner(PARTNER_LOW, 16'h0005);
    go();
    set_mac(MODE_OCTET, 0, 1'b1, 1'b0);
    set_partner(PARTNER_ADD0, 16'h0000);
    go(1);
    set_partner(PARTNER_ADD1, 16'h0000);
    go();
    observe_captures();
    check_buffer(0, 16'd1015, "partner add, then group add");
    go();
    check_buffer(2, 16'd2031, "group add, then partner add");
    go();
    check_lost(lost + 2, "no more partner adds lost");
    end_section();
  endtask

  task automatic test_requant();
    begin_section("requant sources");
    pattern_bytes = {8'h0A, 8'h09, 8'h08, 8'h07, 8'h06, 8'h05, 8'h04, 8'h03, 8'h02, 8'h01};
    load_captures(-77, 99);
    set_operands(pattern_bytes);
    set_weights(1, -2, 3, -4, 5, -6, 7, -8);
    set_mac(MODE_OCTET, 0, 1'b0, 1'b1);
    go(1);
    for (int src = 0; src < 8; src++) begin
      set_rq(src, 3, 2, 1'b0, src);
      go();
    end
    idle(1);
    show_buffer();
    check_buffer(0, 16'hFD01, "lanes 0 and 1");
    go();
    check_buffer(3, 16'hD025, "lanes 6 and 7");
    go();
    for (int src = 8; src < 16; src++) begin
      set_rq(src, 3, 2, 1'b0, src - 8);
      go();
    end
    idle(1);
    show_buffer();
    check_buffer(0, 16'h4AC6, "captures 0 and 1");
    go();
    check_buffer(3, 16'h0000, "sources above 9");
    go();
    for (int src = 0; src < 10; src++) begin
      set_rq(src, 4095, 9, 1'b1, 7 - src % 8);
      go();
    end
    idle(1);
    show_buffer();
    end_section();

    begin_section("requant rounding");
    requant_case(5, 1, 1, 1'b0, 8'd2, "2.5");
    requant_case(7, 1, 1, 1'b0, 8'd4, "3.5");
    requant_case(-5, 1, 1, 1'b0, 8'hFE, "-2.5");
    requant_case(-7, 1, 1, 1'b0, 8'hFC, "-3.5");
    requant_case(13, 1, 2, 1'b0, 8'd3, "3.25");
    requant_case(15, 1, 2, 1'b0, 8'd4, "3.75");
    requant_case(-13, 1, 2, 1'b0, 8'hFD, "-3.25");
    requant_case(-15, 1, 2, 1'b0, 8'hFC, "-3.75");
    requant_case(-1, 1, 1, 1'b0, 8'h00, "-0.5");
    requant_case(1, 1, 1, 1'b0, 8'h00, "0.5");
    requant_case(3, 1, 1, 1'b0, 8'h02, "1.5");
    requant_case(-3, 1, 1, 1'b0, 8'hFE, "-1.5");
    requant_case(-1, 1, 5, 1'b0, 8'h00, "-1/32");
    requant_case(1 << 22, 768, 31, 1'b0, 8'd2, "shift 31 1.5");
    requant_case(1 << 22, 256, 31, 1'b0, 8'd0, "shift 31 0.5");
    requant_case(1 << 22, 1280, 31, 1'b0, 8'd2, "shift 31 2.5");
    requant_case(-(1 << 22), 768, 31, 1'b0, 8'hFE, "shift 31 -1.5");
    requant_case(-(1 << 22), 256, 31, 1'b0, 8'h00, "shift 31 -0.5");
    requant_case(-(1 << 22), 1280, 31, 1'b0, 8'hFE, "shift 31 -2.5");
    requant_case(8388607, 4095, 31, 1'b0, 8'd16, "shift 31 max");
    requant_case(-8388608, 4095, 31, 1'b0, 8'hF0, "shift 31 min");
    requant_case(8388607, 4095, 30, 1'b1, 8'd32, "shift 30 relu");
    requant_case(-1, 4095, 12, 1'b0, 8'hFF, "-4095/4096");
    requant_case(-2049, 1, 12, 1'b0, 8'hFF, "-0.50024");
    requant_case(-2048, 1, 12, 1'b0, 8'h00, "-0.5 shift 12");
    requant_case(6144, 1, 12, 1'b1, 8'd2, "1.5 shift 12 relu");
    requant_case(10240, 1, 12, 1'b1, 8'd2, "2.5 shift 12 relu");
    requant_case(509, 1, 1, 1'b1, 8'd254, "254.5 relu");
    requant_case(511, 1, 1, 1'b1, 8'd255, "255.5 relu");
    requant_case(-257, 1, 1, 1'b0, 8'h80, "-128.5");
    requant_case(255, 1, 1, 1'b0, 8'h7F, "127.5");
    requant_case(253, 1, 1, 1'b0, 8'h7E, "126.5");
    requant_case(-255, 1, 1, 1'b0, 8'h80, "-127.5");
    end_section();

    begin_section("requant saturation");
    requant_case(100, 1, 0, 1'b0, 8'd100, "shift 0");
    requant_case(-100, 1, 0, 1'b0, 8'h9C, "shift 0 negative");
    requant_case(127, 1, 0, 1'b0, 8'd127, "127");
    requant_case(128, 1, 0, 1'b0, 8'd127, "128 signed");
    requant_case(-128, 1, 0, 1'b0, 8'h80, "-128");
    requant_case(-129, 1, 0, 1'b0, 8'h80, "-129");
    requant_case(1000, 1, 0, 1'b0, 8'd127, "1000 signed");
    requant_case(-1000, 1, 0, 1'b0, 8'h80, "-1000 signed");
    requant_case(128, 1, 0, 1'b1, 8'd128, "128 relu");
    requant_case(255, 1, 0, 1'b1, 8'd255, "255 relu");
    requant_case(256, 1, 0, 1'b1, 8'd255, "256 relu");
    requant_case(-1, 1, 0, 1'b1, 8'd0, "-1 relu");
    requant_case(-1000, 7, 0, 1'b1, 8'd0, "-7000 relu");
    requant_case(-8388608, 4095, 0, 1'b0, 8'h80, "min signed");
    requant_case(8388607, 4095, 0, 1'b0, 8'h7F, "max signed");
    requant_case(-8388608, 4095, 0, 1'b1, 8'h00, "min relu");
    requant_case(8388607, 4095, 0, 1'b1, 8'hFF, "max relu");
    requant_case(8388607, 0, 0, 1'b0, 8'h00, "mult 0");
    requant_case(-1, 1, 0, 1'b0, 8'hFF, "-1 signed");
    requant_case(1023, 1, 2, 1'b0, 8'h7F, "255.75 signed");
    requant_case(-1023, 1, 2, 1'b1, 8'h00, "-255.75 relu");
    requant_case(130944, 1, 9, 1'b1, 8'd255, "255.75 shift 9 relu");
    end_section();

    // products just around the clamp and saturation bounds, at every shift
    begin_section("requant shift sweep");
    rng_state = SEEDS[0];
    for (int shift = 0; shift < 32; shift++) begin
      foreach (SWEEP_EDGES[e]) begin
        for (int side = -1; side <= 1; side += 2) begin
          for (int offset = -1; offset <= 1; offset++) begin
            longint target;
            longint x;
            int mult;
            bit relu;
            mult = 1 + pick(4095);
            relu = pick(2) != 0;
            target = side * ((2 * longint'(SWEEP_EDGES[e]) + offset) <<< shift) / 2;
            x = target / mult;
            if (x > 8388607) x = 8388607;
            if (x < -8388608) x = -8388608;
            requant_case(int'(x), mult, shift, relu, requant(value24_t'(x), mult, shift, relu),
                         $sformatf("sweep shift %0d x %0d mult %0d", shift, x, mult));
          end
        end
      end
    end
    end_section();
  endtask

  task automatic test_output_buffer();
    begin_section("buffer bytes from requant");
    load_captures('h00A5C3, 'h123456);
    // capture 1 over 2^16 is 0x12, written into one byte of a word filled with 0xA5C3
    for (int dst = 0; dst < 8; dst++) begin
      fill_buffer(0, 1'b0);
      set_rq(int'(RQ_SRC_CAP1), 1, 16, 1'b0, dst);
      go(1);
      check_buffer(dst / 2, dst[0] ? 16'h12C3 : 16'hA512, $sformatf("requant byte %0d", dst));
      go();
      check_buffer((dst / 2 + 1) % OB_WORDS, 16'hA5C3, "neighbouring word kept");
      go();
    end
    end_section();

    begin_section("buffer words from send");
    load_captures('hFF8001, 'h7F00FE);
    for (int w = 0; w < OB_WORDS; w++) begin
      for (int k = 0; k < 4; k++) begin
        set_send(k / 2, k[0], w);
        go();
        check_buffer(w, k == 0 ? 16'h8001 : k == 1 ? 16'hFFFF : k == 2 ? 16'h00FE : 16'h007F,
                     $sformatf("send %0d to word %0d", k, w));
        go();
      end
    end
    // back-to-back sends to one word, each visible in the next step
    set_send(0, 1'b0, 1);
    go();
    set_send(1, 1'b1, 1);
    cur.ctrl.ob_sel = 2'd1;
    go();
    set_send(0, 1'b1, 1);
    cur.ctrl.ob_sel = 2'd1;
    go();
    check_buffer(1, 16'hFFFF, "last of three sends");
    go();
    end_section();

    begin_section("requant while another word is read");
    load_captures('h000300, 'h000500);
    fill_buffer(0, 1'b0);
    set_rq(int'(RQ_SRC_CAP1), 1, 8, 1'b0, 4);
    cur.ctrl.ob_sel = 2'd2;
    go();
    check_buffer(2, 16'h0300, "word 2 before the write lands");
    go();
    check_buffer(2, 16'h0305, "word 2 after the write lands");
    go();
    set_rq(int'(RQ_SRC_CAP1), 1, 8, 1'b0, 7);
    cur.ctrl.ob_sel = 2'd3;
    go();
    check_buffer(0, 16'h0300, "word 0 read while word 3 is written");
    go();
    check_buffer(3, 16'h0500, "word 3 written");
    go();
    // back-to-back requants, each read on another word the cycle it lands
    for (int dst = 0; dst < 8; dst++) begin
      set_rq(int'(RQ_SRC_CAP0), 1, 0, 1'b1, dst);
      cur.ctrl.ob_sel = OB_SEL_W'(dst / 2 + 2);
      go();
    end
    idle(1);
    show_buffer();
    check_buffer(1, 16'hFFFF, "bytes 2 and 3");
    go();
    end_section();

    begin_section("requant meets send");
    load_captures('hA5C3B4, 'h123456);
    for (int dst = 0; dst < 8; dst++) begin
      set_rq(int'(RQ_SRC_CAP1), 1, 16, 1'b0, dst);
      go();
      set_send(0, 1'b0, dst / 2);
      go();
      check_buffer(dst / 2, dst[0] ? 16'h12B4 : 16'hC312, $sformatf(
                   "requant byte %0d over a send", dst));
      go();
    end
    // requant and send to different words in one cycle
    set_rq(int'(RQ_SRC_CAP1), 1, 16, 1'b0, 1);
    go();
    set_send(1, 1'b1, 2);
    go();
    check_buffer(0, 16'h12B4, "requant word");
    go();
    check_buffer(2, 16'h0012, "send word");
    go();
    // a requant and a send issued in one step land one cycle apart
    set_rq(int'(RQ_SRC_CAP1), 1, 16, 1'b0, 6);
    set_send(0, 1'b1, 3);
    go();
    check_buffer(3, 16'hFFA5, "send lands first");
    go();
    check_buffer(3, 16'hFF12, "requant lands one step later");
    go();
    end_section();
  endtask

  // One flipped copy of each control register, with work in flight
  task automatic test_tmr_upset();
    begin_section("control upset");
    set_operands({8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h03, 8'h02});
    set_all_weights(5);
    for (int copy = 1; copy <= 2; copy++) begin
      set_mac(MODE_OCTET, 0, 1'b1, 1'b1);
      set_rq(0, 1, 0, 1'b0, 0);
      go();
      set_send(0, 1'b0, 1);
      go_upset(copy);
      set_send(0, 1'b0, 2);
      go(1);
      show_buffer();
      check_buffer(2, 16'd25, "group sum through an upset");
      go();
    end
    end_section();
  endtask

  // RANDOM STEPS
  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int pick(int unsigned range);
    return int'(next_random() % range);
  endfunction

  function automatic compute_step_t random_step(bit group_pending, bit collisions);
    compute_step_t s;
    logic [63:0] raw;
    s = '0;
    raw = {next_random(), next_random()};
    s.ctrl = raw[$bits(sched_ctrl_t)-1:0];
    s.ctrl.mac_en = pick(3) != 0;
    s.ctrl.mac_group = pick(3) == 0;
    s.ctrl.mac_clear = pick(6) == 0;
    s.ctrl.mac_sel = pick(4) == 0 ? MAC_SEL_W'(10 + pick(6)) : MAC_SEL_W'(pick(10));
    if (group_pending && !collisions && s.ctrl.partner_op[1]) s.ctrl.partner_op = PARTNER_LOW;
    s.ctrl.rq_en = pick(2) != 0;
    s.ctrl.rq_src = pick(5) == 0 ? RQ_SRC_W'(10 + pick(6)) : RQ_SRC_W'(pick(10));
    s.ctrl.cap_send = pick(2) != 0;
    case (pick(
        4
    ))
      0: s.coef.mult = RQ_MULT_W'(pick(16));
      1: s.coef.mult = 12'hFFF;
      default: s.coef.mult = RQ_MULT_W'(pick(4096));
    endcase
    case (pick(
        4
    ))
      0: s.coef.shift = RQ_SHIFT_W'(pick(32));
      1: s.coef.shift = RQ_SHIFT_W'(pick(4));
      default: s.coef.shift = RQ_SHIFT_W'(8 + pick(16));
    endcase
    s.coef.relu = pick(2) != 0;
    s.wgt = 48'({next_random(), next_random()});
    s.in = {next_random(), next_random()};
    s.cin = 16'(next_random());
    if (pick(8) == 0) s.in = '1;
    if (pick(8) == 0) s.wgt = {LANES{6'b100000}};
    return s;
  endfunction

  task automatic test_random(int unsigned seed, bit collisions);
    compute_step_t s;
    bit group_pending;
    rng_state = seed;
    group_pending = 0;
    begin_section($sformatf("random seed %h%s", seed, collisions ? " collisions" : ""));
    if (collisions) u_dut.check_partner_collision = 1'b0;
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      s = random_step(group_pending, collisions);
      group_pending = s.ctrl.mac_en && s.ctrl.mac_group;
      run_step(s, 1'b0, 0);
    end
    cur.in  = s.in;
    cur.cin = s.cin;
    cur.wgt = s.wgt;
    idle(3);
    flush();
    u_dut.check_partner_collision = 1'b1;
    end_section();
  endtask

  // LAST STEPS OF THE PERIOD
  // Step II-1 is the reserved step, which the tile memory presents as an all-zero step with
  // zero weights. The accumulates and buffer writes of steps II-3 and II-2 land in it or just
  // before it, and the first steps of the next period read them back.
  localparam int PERIOD_END_PERIODS = 4;
  localparam int PERIOD_END_LOOK = 9;  // steps of the next period that read the results

  function automatic void random_operands();
    for (int k = 0; k < DIRS; k++) cur.in[k] = 16'(next_random());
    cur.cin = 16'(next_random());
    cur.wgt = 48'({next_random(), next_random()});
  endfunction

  // A lane holds at most two products and a capture at most eight, and these scales keep
  // most results inside the byte, so a lost accumulate shows instead of saturating away.
  function automatic void random_rq(int src, int dst);
    int shift;
    shift = (src < LANES) ? 16 : 18;
    set_rq(src, 256 + pick(256), shift + pick(2), pick(4) == 0, dst);
  endfunction

  function automatic void period_step(int ii, int period, int step);
    int last;
    last = ii - 1;
    random_operands();
    cur.ctrl.ob_sel = OB_SEL_W'(step % OB_WORDS);

    // read back the previous period
    case (step)
      0: begin
        random_rq(0, 0);
        cur.ctrl.ob_sel = 2;
      end
      1: begin
        random_rq(1, 1);
        set_send(0, 1'b0, 3);
        cur.ctrl.ob_sel = 2;
      end
      2: begin
        random_rq(2, 2);
        cur.ctrl.ob_sel = 3;
      end
      3: begin
        random_rq(3, 3);
        set_send(1, 1'b1, 3);
        cur.ctrl.ob_sel = 0;
      end
      4: begin
        random_rq(int'(RQ_SRC_CAP1), 4);
        cur.ctrl.ob_sel = 3;
      end
      5: begin
        random_rq(7, 5);
        cur.ctrl.ob_sel = 1;
      end
      6: begin
        random_rq(5, 6);
        cur.ctrl.ob_sel = 0;
      end
      7: cur.ctrl.ob_sel = 2;
      8: cur.ctrl.ob_sel = 3;
      default: ;
    endcase

    // work in the last usable steps
    if (step == last - 4) set_mac(MODE_OCTET, 0, 1'b0, 1'b1);
    if (step == last - 3) begin
      set_mac(MODE_QUAD, pick(10), 1'b1, 1'b1);
      if (period % 2 != 0) set_mac(MODE_OCTET, 0, 1'b1, 1'b1);
      random_rq(4, 4);
    end
    if (step == last - 2) begin
      if (period % 2 != 0) set_mac(MODE_QUAD, pick(10), 1'b1, 1'b0);
      else set_mac(MODE_BCAST, pick(10), 1'b0, 1'b0);
      random_rq(6, 5);
    end
    if (step == last) begin
      cur.ctrl = '0;
      cur.coef = '0;
      cur.wgt  = '0;
    end
  endfunction

  task automatic test_period_end(int ii, int unsigned seed);
    int checks_before;
    rng_state = seed;
    begin_section($sformatf("last steps at II %0d", ii));
    initialise_state();
    flush();
    checks_before = checks;
    for (int period = 0; period <= PERIOD_END_PERIODS; period++) begin
      for (int step = 0; step < ii; step++) begin
        if (period == PERIOD_END_PERIODS && step == PERIOD_END_LOOK) break;
        period_step(ii, period, step);
        go();
      end
    end
    flush();
    if (checks - checks_before < PERIOD_END_PERIODS * ii) begin
      section_mismatches++;
      $display("section %s compared only %0d words", section, checks - checks_before);
    end
    end_section();
  endtask

  // Clear every lane, capture and buffer word, so the model knows the whole state
  function automatic void initialise_state();
    set_mac(MODE_ZERO, 0, 1'b0, 1'b1);
    go();
    set_mac(MODE_ZERO, 0, 1'b1, 1'b1);
    set_partner(PARTNER_LOW, 16'h0000);
    go(1);
    fill_buffer(0, 1'b0);
  endfunction

  task automatic test_reset();
    begin_section("reset with work in flight");
    // every kind of work in flight when reset arrives, and steps during reset
    set_operands({OPND_BYTES{8'h5A}});
    set_all_weights(-3);
    set_mac(MODE_OCTET, 0, 1'b1, 1'b0);
    set_rq(8, 77, 3, 1'b0, 5);
    set_send(1, 1'b1, 2);
    go();
    set_mac(MODE_BCAST, 1, 1'b0, 1'b0);
    set_rq(2, 77, 3, 1'b1, 0);
    set_partner(PARTNER_LOW, 16'h1234);
    go_in_reset();
    set_mac(MODE_OCTET, 0, 1'b1, 1'b1);
    set_rq(9, 5, 0, 1'b0, 1);
    set_partner(PARTNER_ADD1, 16'h0001);
    go_in_reset();
    set_mac(MODE_OCTET, 0, 1'b0, 1'b1);
    set_rq(1, 5, 0, 1'b0, 3);
    go_in_reset();

    // steps from the first cycle after reset rebuild the state
    set_operands({8'h00, 8'h00, 8'h08, 8'h07, 8'h06, 8'h05, 8'h04, 8'h03, 8'h02, 8'h01});
    set_all_weights(2);
    set_mac(MODE_OCTET, 0, 1'b1, 1'b1);
    set_partner(PARTNER_LOW, 16'h0100);
    go();
    set_mac(MODE_OCTET, 0, 1'b0, 1'b1);
    go();
    set_send(0, 1'b0, 0);
    set_rq(int'(RQ_SRC_CAP1), 1, 0, 1'b0, 2);
    set_partner(PARTNER_ADD1, 16'h0000);
    go();
    set_send(1, 1'b0, 3);
    set_rq(3, 1, 0, 1'b0, 3);
    go();
    set_rq(7, 1, 0, 1'b0, 4);
    go();
    set_rq(6, 1, 0, 1'b0, 5);
    go();
    check_buffer(0, 16'd20, "group 0 from the first step");
    go();
    check_buffer(1, 16'h0834, "group 1 and lane 3");
    go();
    check_buffer(3, 16'h0134, "group 1 plus partner");
    go();
    check_buffer(2, 16'h0E10, "lanes 7 and 6");
    go();
    end_section();

    begin_section("reset of one cycle");
    initialise_state();
    set_mac(MODE_OCTET, 0, 1'b1, 1'b0);
    set_rq(0, 1, 0, 1'b0, 0);
    go_in_reset();
    initialise_state();
    idle(4);
    check_buffer(3, 16'h0000, "buffer cleared again");
    go();
    end_section();
  endtask

  initial begin
    model = new();
    cur = '0;
    ctrl = '0;
    coef = '0;
    wgt = '0;
    in_regs = '0;
    cin = '0;
    repeat (4) @(negedge clk);
    model.reset();
    checking = 1;

    // the first step after reset starts the initialisation
    begin_section("first steps after reset");
    initialise_state();
    idle(8);
    check_buffer(1, 16'h0000, "buffer cleared");
    go();
    end_section();

    test_operand_modes();
    test_lane_accumulate();
    test_group_accumulate();
    test_partner();
    test_partner_collision();
    test_requant();
    test_output_buffer();
    test_tmr_upset();
    foreach (SEEDS[i]) test_random(SEEDS[i], 1'b0);
    test_random(COLLISION_SEED, 1'b1);
    test_reset();
    test_random(SEEDS[0] ^ 32'h0000_FFFF, 1'b0);
    test_period_end(16, SEEDS[1]);
    test_period_end(32, SEEDS[2]);

    $display("checks: %0d compared, %0d partly known, %0d mismatched, %0d cycles", checks,
             partial_checks, mismatches, cycle);
    $display("partner adds lost to a group accumulate: %0d", model.partner_adds_lost);
    $display("%0d passed, %0d failed", sections_passed, sections_failed);
    foreach (failed_sections[i]) $display("failed: %s", failed_sections[i]);
    if (sections_failed != 0 || checks == 0) begin
      $display("FAIL");
      $fatal(1, "tb_tile_compute failed");
    end
    $display("PASS");
    $finish;
  end

endmodule
