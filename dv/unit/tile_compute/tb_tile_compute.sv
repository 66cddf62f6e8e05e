module tb_tile_compute;

  import rp_pkg::*;
  import rp_sched_pkg::*;
  import rp_compute_model_pkg::*;

  localparam int MAX_CYCLES = 100000;
  localparam int MAX_REPORTS = 12;
  localparam int HISTORY = 3;
  localparam int RANDOM_CYCLES = 1500;
  localparam int unsigned SEEDS[3] = '{32'h0000_1234, 32'h00C0_FFEE, 32'h5EED_0003};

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
  int mismatches = 0;
  int section_mismatches = 0;
  int sections_passed = 0;
  int sections_failed = 0;
  string section = "reset";
  string failed_sections[$];
  int unsigned rng_state;

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("FAIL: watchdog expired after %0d cycles in section %s", MAX_CYCLES, section);
    $fatal(1, "watchdog");
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic string step_text(compute_step_t s);
    return $sformatf(
        {
          "mac en=%0d bank=%0d clr=%0d mode=%0d sel=%0d | red op=%0d bank=%0d lane=%0d | ",
          "rq en=%0d bank=%0d src=%0d mult=%0d shift=%0d relu=%0d | fwd=%0d | wgt=%h in=%h cin=%h"
        },
        s.ctrl.mac_en,
        s.ctrl.mac_bank,
        s.ctrl.mac_clear,
        s.ctrl.mac_mode,
        s.ctrl.mac_sel,
        s.ctrl.red_op,
        s.ctrl.red_bank,
        s.ctrl.red_lane,
        s.ctrl.rq_en,
        s.ctrl.rq_bank,
        s.ctrl.rq_src,
        s.coef.mult,
        s.coef.shift,
        s.coef.relu,
        s.ctrl.fwd_op,
        s.wgt,
        s.in,
        s.cin
    );
  endfunction

  function automatic void report_mismatch(string what, logic [15:0] expected, logic [15:0] seen);
    mismatches++;
    section_mismatches++;
    if (section_mismatches > MAX_REPORTS) return;
    $display("MISMATCH %s cycle %0d section %s: expected %h seen %h", what, cycle, section,
             expected, seen);
    foreach (history[i]) $display("  step E-%0d: %s", history.size() - i, step_text(history[i]));
  endfunction

  // Compare the registered output with the model, then present the next step
  task automatic run_step(compute_step_t s);
    @(negedge clk);
    if (checking) begin
      checks++;
      if (cout !== model.cout) report_mismatch("o_cout", model.cout, cout);
      if (tmr_mismatch !== 1'b0) report_mismatch("o_tmr_mismatch", 16'h0, 16'(tmr_mismatch));
    end
    ctrl = s.ctrl;
    coef = s.coef;
    wgt = s.wgt;
    in_regs = s.in;
    cin = s.cin;
    model.step(s);
    history.push_back(s);
    if (history.size() > HISTORY) void'(history.pop_front());
  endtask

  // STEP QUEUE
  // Tests queue steps and model checks, and one loop plays them, to keep the build small.
  typedef struct {
    bit is_check;
    compute_step_t step;
    logic [15:0] expected;
    string label;
  } queued_t;

  queued_t queued[$];

  function automatic void go(int idle_after = 0);
    queued.push_back('{1'b0, cur, 16'h0, ""});
    cur.ctrl = '0;
    cur.coef = '0;
    repeat (idle_after) queued.push_back('{1'b0, cur, 16'h0, ""});
  endfunction

  function automatic void idle(int count);
    cur.ctrl = '0;
    cur.coef = '0;
    repeat (count) queued.push_back('{1'b0, cur, 16'h0, ""});
  endfunction

  function automatic void check_model(logic [15:0] expected, string label);
    queued.push_back('{1'b1, cur, expected, label});
  endfunction

  // Independent hand-worked values, to keep the model honest
  function automatic void compare_model(logic [15:0] expected, string label);
    checks++;
    if (model.cout !== expected) begin
      mismatches++;
      section_mismatches++;
      $display("MODEL %s section %s: hand value %h, model %h", label, section, expected,
               model.cout);
    end
  endfunction

  task automatic flush();
    queued_t item;
    while (queued.size() != 0) begin
      item = queued.pop_front();
      if (item.is_check) compare_model(item.expected, item.label);
      else run_step(item.step);
    end
  endtask

  function automatic void set_mac(mac_mode_e mode, int sel, bit bank, bit clear);
    cur.ctrl.mac_en = 1'b1;
    cur.ctrl.mac_mode = mode;
    cur.ctrl.mac_sel = MAC_SEL_W'(sel);
    cur.ctrl.mac_bank = bank;
    cur.ctrl.mac_clear = clear;
  endfunction

  function automatic void set_red(red_op_e op, bit bank = 1'b0, int lane = 0);
    cur.ctrl.red_op   = op;
    cur.ctrl.red_bank = bank;
    cur.ctrl.red_lane = 2'(lane);
  endfunction

  function automatic void set_rq(bit bank, int src, int mult, int shift, bit relu);
    cur.ctrl.rq_en = 1'b1;
    cur.ctrl.rq_bank = bank;
    cur.ctrl.rq_src = RQ_SRC_W'(src);
    cur.coef.mult = RQ_MULT_W'(mult);
    cur.coef.shift = RQ_SHIFT_W'(shift);
    cur.coef.relu = relu;
  endfunction

  function automatic void set_fwd(fwd_op_e op);
    cur.ctrl.fwd_op = op;
  endfunction

  function automatic void set_weights(int w0, int w1, int w2, int w3, int w4, int w5, int w6,
                                      int w7);
    int w[LANES];
    w = '{w0, w1, w2, w3, w4, w5, w6, w7};
    foreach (w[l]) cur.wgt[l] = WGT_W'(w[l]);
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
      $display("section %-28s PASS", section);
    end else begin
      sections_failed++;
      failed_sections.push_back(section);
      $display("section %-28s FAIL (%0d mismatches)", section, section_mismatches);
    end
  endtask

  // OBSERVATION
  // Every lane of a bank goes out through both captures, low word then high word.
  function automatic void observe_bank(bit bank);
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      set_red(RED_LOAD, bank, lane);
      go();
      set_fwd(FWD_CAP0_LO);
      go();
      set_fwd(FWD_CAP0_HI);
      go();
      set_fwd(FWD_CAP1_LO);
      go();
      set_fwd(FWD_CAP1_HI);
      if (lane == GROUP_LANES - 1) go();
    end
  endfunction

  function automatic void observe_captures();
    set_fwd(FWD_CAP0_LO);
    go();
    set_fwd(FWD_CAP0_HI);
    go();
    set_fwd(FWD_CAP1_LO);
    go();
    set_fwd(FWD_CAP1_HI);
    go();
  endfunction

  // Requant issued now, forwarded to both bytes once the result is usable
  function automatic void observe_requant(bit bank, int src, int mult, int shift, bit relu);
    set_rq(bank, src, mult, shift, relu);
    go(1);
    set_fwd(FWD_RQ_LO);
    go();
    set_fwd(FWD_RQ_HI);
    go();
  endfunction

  // Captures take exact 24-bit values through a zero lane and the partner path
  function automatic void load_captures(int value0, int value1);
    logic [23:0] v0, v1;
    v0 = 24'(value0);
    v1 = 24'(value1);
    set_mac(MODE_ZERO, 0, 1'b1, 1'b1);
    go(1);
    set_red(RED_LOAD, 1'b1, 0);
    go();
    cur.cin = v0[15:0];
    set_red(RED_PLO);
    go();
    cur.cin = {8'h00, v0[23:16]};
    set_red(RED_PADD0);
    go();
    cur.cin = v1[15:0];
    set_red(RED_PLO);
    go();
    cur.cin = {8'h00, v1[23:16]};
    set_red(RED_PADD1);
    go();
  endfunction

  // Requant of a capture value, checked against a hand-worked byte
  function automatic void requant_case(int x, int mult, int shift, bit relu, logic [7:0] expected,
                                       string label);
    load_captures(x, -x);
    set_fwd(FWD_CAP0_LO);
    go();
    observe_requant(1'b0, int'(RQ_SRC_CAP0), mult, shift, relu);
    check_model({expected, expected}, label);
  endfunction

  // TESTS
  logic [OPND_BYTES-1:0][7:0] pattern_bytes;

  task automatic test_operand_modes();
    pattern_bytes = {8'hAA, 8'h99, 8'h88, 8'h77, 8'h66, 8'h55, 8'h44, 8'h33, 8'h22, 8'h11};
    set_operands(pattern_bytes);
    set_weights(31, -32, 1, -1, 17, -7, 5, -19);

    begin_section("broadcast");
    for (int sel = 0; sel < 16; sel++) begin
      set_mac(MODE_BCAST, sel, sel[0], 1'b1);
      go(1);
      observe_bank(sel[0]);
      if (sel == 3) check_model(16'hFFFF, "bcast sel 3 lane 7 high");
    end
    // lane 1 of sel 3 is 0x44 * -32
    set_mac(MODE_BCAST, 3, 1'b0, 1'b1);
    go(1);
    set_red(RED_LOAD, 1'b0, 1);
    go();
    set_fwd(FWD_CAP0_LO);
    go();
    check_model(16'(-2176), "bcast sel 3 lane 1");
    end_section();

    begin_section("quad");
    for (int sel = 0; sel < 16; sel++) begin
      set_mac(MODE_QUAD, sel, ~sel[0], 1'b1);
      go(1);
      observe_bank(~sel[0]);
    end
    // pair 6 is (E, C): lane 6 takes C low (0x99) with weight 5
    set_mac(MODE_QUAD, 6, 1'b0, 1'b1);
    go(1);
    set_red(RED_LOAD, 1'b0, 2);
    go();
    set_fwd(FWD_CAP1_LO);
    go();
    check_model(16'd765, "quad pair 6 lane 6");
    end_section();

    begin_section("octet and zero");
    for (int sel = 0; sel < 16; sel += 5) begin
      set_mac(MODE_OCTET, sel, sel[1], 1'b1);
      go(1);
      observe_bank(sel[1]);
    end
    set_red(RED_LOAD, 1'b0, 3);
    go();
    set_fwd(FWD_CAP1_LO);
    go();
    check_model(16'(136 * -19), "octet lane 7");
    for (int sel = 0; sel < 16; sel += 3) begin
      set_mac(MODE_ZERO, sel, sel[0], 1'b1);
      go(1);
      observe_bank(sel[0]);
    end
    end_section();

    begin_section("operand extremes");
    for (int trial = 0; trial < 8; trial++) begin
      for (int b = 0; b < OPND_BYTES; b++) pattern_bytes[b] = (trial[0] ^ b[0]) ? 8'hFF : 8'h00;
      if (trial >= 4) pattern_bytes = {OPND_BYTES{8'hFF}};
      set_operands(pattern_bytes);
      if (trial[1]) set_weights(31, 31, 31, 31, 31, 31, 31, 31);
      else set_weights(-32, -32, -32, -32, -32, -32, -32, -32);
      set_mac(mac_mode_e'(trial % 3), trial + 1, trial[0], 1'b1);
      go(1);
      observe_bank(trial[0]);
    end
    end_section();
  endtask

  task automatic test_accumulate();
    begin_section("accumulate and banks");
    pattern_bytes = {8'h0A, 8'h09, 8'h08, 8'h07, 8'h06, 8'h05, 8'h04, 8'h03, 8'h02, 8'h01};
    set_operands(pattern_bytes);
    set_weights(3, -3, 7, -7, 31, -32, 1, -1);
    // back to back: clear, add, add on bank A while bank B is cleared between them
    set_mac(MODE_OCTET, 0, 1'b0, 1'b1);
    go();
    set_mac(MODE_OCTET, 0, 1'b0, 1'b0);
    go();
    set_mac(MODE_BCAST, 9, 1'b1, 1'b1);
    go();
    set_mac(MODE_QUAD, 4, 1'b0, 1'b0);
    go();
    set_mac(MODE_BCAST, 0, 1'b1, 1'b0);
    go(1);
    observe_bank(1'b0);
    observe_bank(1'b1);
    // lane 4 of A: 5*31 + 5*31 + 3*31, quad pair 4 (E, S) gives lane 4 the low byte of E
    set_red(RED_LOAD, 1'b0, 0);
    go();
    set_fwd(FWD_CAP1_LO);
    go();
    check_model(16'd403, "bank A lane 4");

    // a bank read in E+1 still holds the old value, from E+2 it holds the new one
    set_weights(1, 1, 1, 1, 1, 1, 1, 1);
    set_mac(MODE_BCAST, 0, 1'b0, 1'b1);
    go();
    set_red(RED_LOAD, 1'b0, 0);
    go();
    set_fwd(FWD_CAP0_LO);
    set_red(RED_LOAD, 1'b0, 0);
    go();
    check_model(16'd15, "bank A lane 0 before clear lands");
    set_fwd(FWD_CAP0_LO);
    go();
    check_model(16'd1, "bank A lane 0 after clear lands");

    // clear in the middle of a run restarts the sum
    for (int i = 0; i < 6; i++) begin
      set_mac(MODE_OCTET, 0, 1'b1, i == 0 || i == 3);
      go();
    end
    idle(1);
    observe_bank(1'b1);
    set_red(RED_LOAD, 1'b1, 2);
    go();
    set_fwd(FWD_CAP0_LO);
    go();
    check_model(16'd9, "bank B lane 2 after second clear");
    end_section();
  endtask

  task automatic test_reducer();
    begin_section("reducer sums");
    pattern_bytes = {8'hC8, 8'h64, 8'hFF, 8'h80, 8'h7F, 8'h01, 8'hFE, 8'h40, 8'h20, 8'h10};
    set_operands(pattern_bytes);
    set_weights(-32, 31, -5, 9, 31, -32, -1, 12);
    for (int bank = 0; bank < 2; bank++) begin
      set_mac(MODE_OCTET, 0, bank[0], 1'b1);
      go(1);
      set_red(RED_LOAD, bank[0], 0);
      go();
      set_red(RED_ADD, bank[0], 1);
      go();
      set_red(RED_ADD, bank[0], 2);
      go();
      set_red(RED_ADD, bank[0], 3);
      go();
      observe_captures();
    end
    check_model(16'hFFFF, "group 1 sum high");
    // group 0 is 0x10*-32 + 0x20*31 + 0x40*-5 + 0xFE*9 and group 1 is 0x01*31 + 0x7F*-32 +
    // 0x80*-1 + 0xFF*12
    set_red(RED_LOAD, 1'b1, 0);
    go();
    set_red(RED_ADD, 1'b1, 1);
    go();
    set_red(RED_ADD, 1'b1, 2);
    go();
    set_red(RED_ADD, 1'b1, 3);
    go();
    set_fwd(FWD_CAP0_LO);
    go();
    check_model(16'd2446, "group 0 sum");
    set_fwd(FWD_CAP1_LO);
    go();
    check_model(16'(-1101), "group 1 sum");
    // repeated adds of one lane
    set_red(RED_ADD, 1'b0, 1);
    go();
    set_red(RED_ADD, 1'b0, 1);
    go();
    set_red(RED_ADD, 1'b1, 3);
    go();
    observe_captures();
    end_section();

    begin_section("partner");
    load_captures(0, 0);
    cur.cin = 16'hBEEF;
    set_red(RED_PLO);
    go();
    cur.cin = 16'h1280;
    set_red(RED_PADD0);
    go();
    cur.cin = 16'h00FF;
    set_red(RED_PADD1);
    go();
    observe_captures();
    check_model(16'hFFFF, "partner add 1 high");
    set_fwd(FWD_CAP0_HI);
    go();
    check_model(16'hFF80, "partner add 0 high");
    // partial added onto a bank sum, then a second partial onto the result
    set_red(RED_LOAD, 1'b0, 2);
    go();
    cur.cin = 16'h0001;
    set_red(RED_PLO);
    go();
    cur.cin = 16'hFFFF;
    set_red(RED_PADD0);
    go();
    cur.cin = 16'h7FFE;
    set_red(RED_PADD1);
    go();
    cur.cin = 16'h5555;
    set_red(RED_PLO);
    go();
    cur.cin = 16'h0080;
    set_red(RED_PADD1);
    go();
    cur.cin = 16'h0000;
    set_red(RED_PADD0);
    go();
    observe_captures();
    // partner is kept across steps with other reducer operations
    set_red(RED_LOAD, 1'b1, 1);
    go();
    set_red(RED_NONE);
    go();
    cur.cin = 16'h00F0;
    set_red(RED_PADD0);
    go();
    observe_captures();
    load_captures(0, 0);
    cur.cin = 16'h0001;
    set_red(RED_PLO);
    go();
    set_red(RED_NONE);
    set_fwd(FWD_CAP0_HI);
    go();
    cur.cin = 16'h0000;
    set_red(RED_PADD1);
    go();
    set_fwd(FWD_CAP1_LO);
    go();
    check_model(16'h0001, "partner held");
    end_section();

    begin_section("capture sign extension");
    load_captures('h800000, 'h7F0000);
    observe_captures();
    set_fwd(FWD_CAP0_HI);
    go();
    check_model(16'hFF80, "capture 0 high");
    set_fwd(FWD_CAP1_HI);
    go();
    check_model(16'h007F, "capture 1 high");
    load_captures('hFFFFFF, 'h00FFFF);
    observe_captures();
    load_captures('h123456, 'hEDCBA9);
    observe_captures();
    end_section();
  endtask

  task automatic test_requant();
    begin_section("requant sources");
    pattern_bytes = {8'h0A, 8'h09, 8'h08, 8'h07, 8'h06, 8'h05, 8'h04, 8'h03, 8'h02, 8'h01};
    load_captures(-77, 99);
    set_operands(pattern_bytes);
    set_weights(1, -2, 3, -4, 5, -6, 7, -8);
    set_mac(MODE_OCTET, 0, 1'b0, 1'b1);
    go();
    set_weights(-9, 10, -11, 12, -13, 14, -15, 16);
    set_mac(MODE_OCTET, 0, 1'b1, 1'b1);
    go(1);
    for (int bank = 0; bank < 2; bank++)
      for (int src = 0; src < 16; src++) begin
        observe_requant(bank[0], src, 3, 2, 1'b0);
        if (bank == 1 && src == 7) check_model(16'h6060, "bank B lane 7");
        if (src == 8) check_model(16'hC6C6, "capture 0");
        if (src == 9) check_model(16'h4A4A, "capture 1");
        if (src == 12) check_model(16'h0000, "source above 9");
      end
    end_section();

    begin_section("requant timing");
    // results of consecutive requants land in consecutive cycles and hold
    set_fwd(FWD_CAP0_LO);
    go();
    set_rq(1'b0, 0, 1, 0, 1'b0);
    go();
    set_rq(1'b0, 1, 1, 0, 1'b0);
    set_fwd(FWD_RQ_LO);
    go();
    set_fwd(FWD_RQ_HI);
    go();
    check_model(16'h0100, "E+1 old, E+2 new");
    set_fwd(FWD_RQ_LO);
    go();
    set_fwd(FWD_RQ_LO);
    go(3);
    set_fwd(FWD_RQ_HI);
    go();
    check_model(16'hFCFC, "held");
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
    requant_case(509, 1, 1, 1'b1, 8'd254, "254.5 relu");
    requant_case(511, 1, 1, 1'b1, 8'd255, "255.5 relu");
    requant_case(-257, 1, 1, 1'b0, 8'h80, "-128.5");
    requant_case(255, 1, 1, 1'b0, 8'h7F, "127.5");
    end_section();

    begin_section("forward bytes");
    load_captures('h00A5C3, 'h123456);
    set_fwd(FWD_CAP0_LO);
    go();
    observe_requant(1'b0, int'(RQ_SRC_CAP1), 1, 16, 1'b0);
    check_model(16'h1212, "both bytes");
    set_fwd(FWD_CAP0_LO);
    go();
    set_fwd(FWD_RQ_LO);
    go();
    check_model(16'hA512, "low byte, high kept");
    set_fwd(FWD_CAP0_LO);
    go();
    set_fwd(FWD_RQ_HI);
    go();
    check_model(16'h12C3, "high byte, low kept");
    set_fwd(FWD_NONE);
    go();
    cur.ctrl.fwd_op = 3'd3;
    go();
    check_model(16'h12C3, "reserved forward holds");
    end_section();
  endtask

  task automatic test_saturating_sums();
    begin_section("all maximum, wrap");
    set_operands({OPND_BYTES{8'hFF}});
    set_weights(31, 31, 31, 31, 31, 31, 31, 31);
    set_mac(MODE_OCTET, 0, 1'b0, 1'b1);
    go();
    set_weights(-32, -32, -32, -32, -32, -32, -32, -32);
    set_mac(MODE_BCAST, 5, 1'b1, 1'b1);
    go();
    for (int i = 1; i < 1000; i++) begin
      set_weights(31, 31, 31, 31, 31, 31, 31, 31);
      set_mac(MODE_QUAD, i % 10, 1'b0, 1'b0);
      go();
      set_weights(-32, -32, -32, -32, -32, -32, -32, -32);
      set_mac(MODE_OCTET, 0, 1'b1, 1'b0);
      go();
    end
    idle(1);
    observe_bank(1'b0);
    observe_bank(1'b1);
    for (int relu = 0; relu < 2; relu++)
      for (int bank = 0; bank < 2; bank++) begin
        observe_requant(bank[0], 3, 1, 0, relu[0]);
        observe_requant(bank[0], 5, 4095, 12, relu[0]);
        observe_requant(bank[0], 6, 1, 16, relu[0]);
      end
    observe_requant(1'b0, 0, 4095, 0, 1'b1);
    check_model(16'hFFFF, "A at 7905000 relu");
    observe_requant(1'b1, 0, 4095, 0, 1'b0);
    check_model(16'h8080, "B at -8160000 signed");
    observe_requant(1'b0, 0, 1, 15, 1'b1);
    check_model(16'hF1F1, "A 241.2");
    // 1100 steps wrap both banks
    for (int i = 0; i < 100; i++) begin
      set_weights(31, 31, 31, 31, 31, 31, 31, 31);
      set_mac(MODE_BCAST, i % 10, 1'b0, 1'b0);
      go();
      set_weights(-32, -32, -32, -32, -32, -32, -32, -32);
      set_mac(MODE_BCAST, 9 - i % 10, 1'b1, 1'b0);
      go();
    end
    idle(1);
    observe_bank(1'b0);
    observe_bank(1'b1);
    set_red(RED_LOAD, 1'b0, 0);
    go();
    set_fwd(FWD_CAP0_HI);
    go();
    check_model(16'hFF84, "A wrapped high");
    set_fwd(FWD_CAP0_LO);
    go();
    check_model(16'hAECC, "A wrapped low");
    set_red(RED_LOAD, 1'b1, 0);
    go();
    set_fwd(FWD_CAP1_HI);
    go();
    check_model(16'h0077, "B wrapped high");
    set_fwd(FWD_CAP1_LO);
    go();
    check_model(16'h0980, "B wrapped low");
    observe_requant(1'b0, 2, 1, 0, 1'b0);
    observe_requant(1'b1, 2, 1, 0, 1'b1);
    // capture adds wrap too
    set_red(RED_LOAD, 1'b1, 0);
    go();
    set_red(RED_ADD, 1'b1, 1);
    go();
    observe_captures();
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

  task automatic test_random(int unsigned seed);
    compute_step_t s;
    logic [63:0] raw;
    rng_state = seed;
    begin_section($sformatf("random seed %h", seed));
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      s = '0;
      raw = {next_random(), next_random()};
      s.ctrl = raw[$bits(sched_ctrl_t)-1:0];
      s.ctrl.mac_en = pick(3) != 0;
      s.ctrl.mac_clear = pick(6) == 0;
      s.ctrl.mac_sel = pick(4) == 0 ? MAC_SEL_W'(10 + pick(6)) : MAC_SEL_W'(pick(10));
      s.ctrl.red_op = pick(3) == 0 ? 3'd0 : 3'(pick(8));
      s.ctrl.rq_en = pick(2) != 0;
      s.ctrl.rq_src = pick(5) == 0 ? RQ_SRC_W'(10 + pick(6)) : RQ_SRC_W'(pick(10));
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
      run_step(s);
    end
    cur.in  = s.in;
    cur.cin = s.cin;
    cur.wgt = s.wgt;
    idle(3);
    end_section();
  endtask

  // Clear every bank, capture, partner and requant result so the model and the design agree
  task automatic initialise_state();
    cur = '0;
    set_mac(MODE_ZERO, 0, 1'b0, 1'b1);
    go();
    set_mac(MODE_ZERO, 0, 1'b1, 1'b1);
    go(1);
    set_red(RED_LOAD, 1'b0, 0);
    set_rq(1'b0, 15, 0, 0, 1'b0);
    go();
    set_red(RED_PLO);
    go();
    set_fwd(FWD_RQ_LO);
    go();
    set_fwd(FWD_RQ_HI);
    go();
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
    rst_n = 1'b1;
    model.reset();

    initialise_state();
    flush();
    checking = 1;
    begin_section("idle after initialisation");
    idle(4);
    end_section();

    test_operand_modes();
    test_accumulate();
    test_reducer();
    test_requant();
    test_saturating_sums();
    foreach (SEEDS[i]) test_random(SEEDS[i]);

    $display("checks: %0d compared, %0d mismatched, %0d cycles", checks, mismatches, cycle);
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
