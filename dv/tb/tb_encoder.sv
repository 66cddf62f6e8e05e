module tb_encoder;

  import rp_pkg::*;
  import rp_sched_pkg::*;
  import rp_reg_pkg::*;
  import rp_scoreboard_pkg::*;

  localparam int GAIN_CODE_W = 153;
  localparam int MAC_EN_BIT = 41;
  localparam int SAFE_DISTANCE = 3;  // cycles kept between a backdoor write and the event it must not race

  // CLOCK AND RESET
  logic clk = 0;
  logic rst_n = 0;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic [FE_W-1:0] fe_cells;
  logic fe_strobe;
  logic [TAG_W-1:0] fe_tag;
  logic [31:0] up_data;
  logic up_valid;
  logic up_first;
  logic sda_oe;
  logic alarm;

  rp_encoder_top dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_fe_cells(fe_cells),
    .i_fe_strobe(fe_strobe),
    .i_fe_tag(fe_tag),
    .o_up_data(up_data),
    .o_up_valid(up_valid),
    .o_up_first(up_first),
    .i_scl(1'b1),
    .i_sda(1'b1),
    .o_sda_oe(sda_oe),
    .i_i2c_addr(3'd0),
    .o_alarm(alarm)
  );

  rp_fe_driver u_fe (
    .i_clk(clk),
    .i_cycle(cycle),
    .o_fe_cells(fe_cells),
    .o_fe_strobe(fe_strobe),
    .o_fe_tag(fe_tag)
  );

  rp_uplink_monitor u_up (
    .i_clk(clk),
    .i_cycle(cycle),
    .i_up_data(up_data),
    .i_up_valid(up_valid),
    .i_up_first(up_first)
  );

  `include "rp_backdoor.svh"

  // CONFIGURATION IMAGE
  logic [MEM_W-1:0] sched_image[TILES][STEPS];
  logic [MEM_W-1:0] wgt_image[TILES][STEPS];
  logic [GAIN_CODE_W-1:0] gain_image[FE_WORDS];
  int cfg_ii;
  int cfg_egress_periods;
  int cfg_egress_step;
  logic [7:0] ctrl_signed;

  string test_name;
  int unsigned seed;
  longint max_cycles;
  longint armed_strobe;  // cycle 0 of the frame accepted in ARMED
  bit uplink_quiet;
  int quiet_violations;

  function automatic void read_cfg(string path);
    int fd;
    string line;
    string key;
    string name;
    int a;
    int b;
    logic [MEM_W-1:0] word;
    logic [GAIN_CODE_W-1:0] code;

    foreach (sched_image[t, s]) begin
      sched_image[t][s] = '0;
      wgt_image[t][s] = '0;
    end
    foreach (gain_image[k]) gain_image[k] = '0;
    cfg_ii = -1;
    cfg_egress_periods = -1;
    cfg_egress_step = -1;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "FAIL: cannot open configuration %s", path);
    while ($fgets(line, fd) > 0) begin
      key = "";
      if ($sscanf(line, "%s", key) != 1 || key.substr(0, 0) == "#") continue;
      if (key == "reg") begin
        void'($sscanf(line, "reg %s %d", name, a));
        if (name == "ii") cfg_ii = a;
        else if (name == "egress_periods") cfg_egress_periods = a;
        else if (name == "egress_step") cfg_egress_step = a;
        else $fatal(1, "FAIL: unknown register %s in %s", name, path);
      end else if (key == "gain") begin
        if ($sscanf(line, "gain %d %h", a, code) != 2 || a >= FE_WORDS) $fatal(1, "FAIL: bad line in %s: %s", path, line);
        gain_image[a] = code;
      end else if (key == "sched" || key == "wgt") begin
        if ($sscanf(line, "%s %d %d %h", name, a, b, word) != 4 || a >= TILES || b >= STEPS)
          $fatal(1, "FAIL: bad line in %s: %s", path, line);
        if (key == "sched") sched_image[a][b] = word;
        else wgt_image[a][b] = word;
      end else $fatal(1, "FAIL: unknown key %s in %s", key, path);
    end
    $fclose(fd);
    if (cfg_ii < II_MIN_DEFAULT || cfg_ii > II_MAX || cfg_egress_periods < 0 || cfg_egress_step < 0)
      $fatal(1, "FAIL: %s lacks ii, egress_periods or egress_step", path);
  endfunction

  // SEQUENCING HELPERS
  task automatic wait_state(seq_state_e target, int limit, string what);
    int waited = 0;
    @(negedge clk);
    while (bd_state() != target && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    sb.check(bd_state() == target, $sformatf("%s: state %0d after %0d cycles, expected %s", what, bd_state(), waited,
                                             target.name()));
    if (bd_state() != target) finish_test();
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 0;
    repeat (cycles) @(negedge clk);
    rst_n = 1;
  endtask

  task automatic load_configuration();
    @(negedge clk);
    for (int t = 0; t < TILES; t++)
      for (int s = 0; s < STEPS; s++) begin
        bd_write_mem(t, 0, s, sched_image[t][s]);
        bd_write_mem(t, 1, s, wgt_image[t][s]);
      end
    for (int k = 0; k < FE_WORDS; k++) bd_write_gain(k, gain_image[k]);
    bd_write_datapath(cfg_ii, cfg_egress_periods, cfg_egress_step);
    bd_write_ctrl(ctrl_signed);
    @(negedge clk);
  endtask

  // Sets RUN and starts traffic three cycles after ARMED is reached
  task automatic arm();
    @(negedge clk);
    bd_write_ctrl(ctrl_signed | 8'h01);
    wait_state(SEQ_ARMED, 16, "arm");
    sb.arm();
    armed_strobe = cycle + 3;
    u_fe.start_at(armed_strobe);
  endtask

  task automatic bring_up();
    apply_reset(4);
    wait_state(SEQ_CONFIG, 200, "end of INIT");
    load_configuration();
    arm();
  endtask

  task automatic drain();
    longint limit = cycle + sb.timeout + 8;
    while (sb.pending.size() > 0 && cycle < limit) @(negedge clk);
    repeat (8) @(negedge clk);
  endtask

  function automatic longint slot(int period);
    return armed_strobe + longint'(period) * cfg_ii;
  endfunction

  function automatic longint exec_cycle(int period, int step);
    return slot(period) + START_LAT + step;
  endfunction

  // First cycle from FROM at least SAFE_DISTANCE away from every AVOID cycle, modulo II
  function automatic longint safe_cycle(longint from, longint avoid[$]);
    for (longint c = from; c < from + cfg_ii; c++) begin
      bit ok = 1;
      foreach (avoid[i]) begin
        longint d = ((c - avoid[i]) % cfg_ii + cfg_ii) % cfg_ii;
        if (d < SAFE_DISTANCE || d > cfg_ii - SAFE_DISTANCE) ok = 0;
      end
      if (ok) return c;
    end
    $fatal(1, "FAIL: no safe cycle in period from %0d", from);
    return from;
  endfunction

  task automatic wait_until(longint target);
    @(negedge clk);
    while (cycle < target) @(negedge clk);
  endtask

  task automatic check_counter(int index, int expected, string name);
    int value = bd_counter(index);
    if (value < 0) sb.check(0, $sformatf("counter %s has no index %0d", name, index));
    else sb.check(value == expected, $sformatf("counter %s is %0d, expected %0d", name, value, expected));
  endtask

  // UPLINK QUIET CHECK
  always @(negedge clk)
    if (uplink_quiet && up_valid === 1'b1) begin
      quiet_violations++;
      sb.check(0, $sformatf("uplink word %h at cycle %0d after reset", up_data, cycle));
    end

  always @(negedge clk) if (sb != null) sb.tick(cycle);

  // TESTS
  task automatic test_dense_random();
    bring_up();
    u_fe.run(300);
    drain();
  endtask

  // Plants FLIPS in one word during [plant, clean) and books the executions that read it
  task automatic plant_fault(int tile, bit weight, int addr, logic [MEM_W-1:0] flips, int plant_period, int periods,
                             bit uncorrectable);
    longint avoid[$];
    longint plant;
    longint clean;
    logic [MEM_W-1:0] original;

    avoid.push_back(exec_cycle(0, addr) - 2);
    plant = safe_cycle(slot(plant_period), avoid);
    clean = safe_cycle(slot(plant_period + periods), avoid);
    wait_until(plant);
    original = bd_read_mem(tile, weight, addr);
    bd_write_mem(tile, weight, addr, original ^ flips);
    $display("cycle %0d: %s word tile %0d addr %0d flipped by %h until cycle %0d", cycle, weight ? "weight" : "schedule",
             tile, addr, flips, clean);

    if (uncorrectable)
      for (int p = 0; p <= plant_period + periods + 1; p++)
        if (exec_cycle(p, addr) - 2 >= plant && exec_cycle(p, addr) - 2 < clean) sb.add_ecc_execution(exec_cycle(p, addr));

    wait_until(clean);
    bd_write_mem(tile, weight, addr, original);
  endtask

  function automatic logic [MEM_W-1:0] bit_flips(int count, int width);
    logic [MEM_W-1:0] flips = '0;
    while ($countones(flips) < count) flips[$urandom % width] = 1;
    return flips;
  endfunction

  task automatic test_ecc_double();
    int sched_tile = -1;
    int sched_addr = cfg_egress_step + 1;
    int wgt_tile = -1;
    int wgt_addr = -1;

    // Column 3 tile driving the second capture, and the first MAC step of the array
    for (int r = 0; r < ROWS && sched_tile < 0; r++)
      if (sched_image[r*COLS+COLS-1][sched_addr] != '0) sched_tile = r * COLS + COLS - 1;
    if (sched_tile < 0) sched_tile = COLS - 1;
    for (int t = 0; t < TILES && wgt_tile < 0; t++)
      for (int s = 0; s < cfg_ii - 1 && wgt_tile < 0; s++)
        if (sched_image[t][s][MAC_EN_BIT]) begin
          wgt_tile = t;
          wgt_addr = s;
        end
    sb.check(wgt_tile >= 0, "configuration has no MAC step");
    if (wgt_tile < 0) finish_test();
    $display("targets: schedule tile %0d addr %0d, weight tile %0d addr %0d", sched_tile, sched_addr, wgt_tile,
             wgt_addr);

    bring_up();
    fork
      u_fe.run(110);
    join_none

    // Single errors are corrected
    plant_fault(sched_tile, 0, sched_addr, bit_flips(1, SCHED_DATA_W + SCHED_ECC_W), 8, 6, 0);
    plant_fault(wgt_tile, 1, wgt_addr, bit_flips(1, WGT_DATA_W + WGT_ECC_W), 16, 6, 0);

    // Double errors raise the alarm for the frames in flight
    plant_fault(sched_tile, 0, sched_addr, bit_flips(2, SCHED_DATA_W + SCHED_ECC_W), 30, 3, 1);
    plant_fault(wgt_tile, 1, wgt_addr, bit_flips(2, WGT_DATA_W + WGT_ECC_W), 60, 3, 1);

    wait fork;
    drain();
    sb.check(sb.ecc_exec.size() >= 4, $sformatf("only %0d uncorrectable executions booked", sb.ecc_exec.size()));
  endtask

  task automatic test_missing_and_tags();
    bring_up();
    u_fe.run(20);
    repeat (3) u_fe.missing();
    u_fe.run(20);
    u_fe.jump_tag(5);
    u_fe.run(20);
    check_counter(CNT_MISSING, 3, "MISSING");
    check_counter(CNT_TAG_ERRORS, 1, "TAG_ERRORS");
    check_counter(CNT_DROPPED, 0, "DROPPED");
    drain();
  endtask

  task automatic test_offphase_relock();
    int limit;

    bring_up();
    u_fe.run(20);
    u_fe.early();

    // DRAIN ends once the frames in flight have left
    limit = sb.timeout + 2 * cfg_ii;
    wait_state(SEQ_ARMED, limit, "relock after off-phase strobe");
    repeat (8) @(negedge clk);
    sb.check(sb.pending.size() == 0, $sformatf("%0d accepted frames still without packet in ARMED", sb.pending.size()));
    check_counter(CNT_DROPPED, 1, "DROPPED");

    sb.arm();
    armed_strobe = cycle + 3;
    u_fe.start_at(armed_strobe);
    u_fe.run(20);
    drain();
  endtask

  task automatic test_reconfig();
    longint avoid[$];
    longint stop;
    int invalid;

    bring_up();
    u_fe.run(30);

    // Clear RUN away from the accept and token read cycles
    avoid.push_back(slot(0) + 1);
    avoid.push_back(slot(0) + sb.cap1_offset + ALARM_LAT);
    stop = safe_cycle(slot(29) + FE_WORDS + 1, avoid);
    wait_until(stop);
    bd_write_ctrl(ctrl_signed);
    invalid = sb.invalidate_in_flight(cycle);
    $display("cycle %0d: RUN cleared, %0d frames in flight", cycle, invalid);
    sb.check(invalid > 0, "no frame in flight when RUN was cleared");

    wait_state(SEQ_CONFIG, sb.timeout + 3 * cfg_ii, "stop after RUN cleared");
    repeat (8) @(negedge clk);
    sb.check(sb.pending.size() == 0, $sformatf("%0d frames still without packet in CONFIG", sb.pending.size()));

    arm();
    u_fe.run(30);
    drain();
  endtask

  task automatic test_reset_traffic();
    longint reset_at;
    longint released;
    int header;

    bring_up();
    u_fe.run(30);

    // Reset four cycles before a header is due, with the previous packet done
    header = 0;
    while (slot(header) + sb.cap1_offset + ALARM_LAT + 1 - 4 <= cycle + 1) header++;
    reset_at = slot(header) + sb.cap1_offset + ALARM_LAT + 1 - 4;
    wait_until(reset_at);
    rst_n = 0;
    uplink_quiet = 1;
    @(negedge clk);
    sb.check(sb.pending.size() > 0, "no frame in flight at reset");
    foreach (sb.pending[i])
      sb.check(sb.pending[i].strobe + sb.cap1_offset + ALARM_LAT + 1 >= reset_at,
               $sformatf("tag %0d should have left before reset", sb.pending[i].tag));
    $display("cycle %0d: reset with %0d frames in flight", cycle, sb.pending.size());
    sb.flush();
    u_up.flush();
    repeat (3) @(negedge clk);
    rst_n = 1;
    released = cycle;

    // Strobes right after reset and in INIT are dropped
    u_fe.stray_strobes(released + 2, 3);
    wait_state(SEQ_CONFIG, 200, "end of INIT after reset");
    check_counter(CNT_DROPPED, 3, "DROPPED");
    load_configuration();
    uplink_quiet = 0;
    sb.check(quiet_violations == 0, $sformatf("%0d uplink words after reset", quiet_violations));

    arm();
    u_fe.run(30);
    drain();
  endtask

  `include "rp_upsets.svh"

  // RUN AND REPORT
  task automatic finish_test();
    int failed = sb.report(test_name);
    if (failed == 0) begin
      $display("PASS: %s", test_name);
      $finish;
    end else $fatal(1, "FAIL: %s", test_name);
  endtask

  initial begin
    string net;
    string cfg;
    int last;

    sb = new();
    if (!$value$plusargs("test=%s", test_name)) test_name = "dense_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("net=%s", net)) net = "dv/tests/cases/dense64.net";
    if (!$value$plusargs("cfg=%s", cfg)) cfg = "dv/tests/cases/dense64.cfg";
    void'($urandom(seed));

    if (rp_model_load(net) != 0) $fatal(1, "FAIL: model cannot load %s", net);
    last = rp_model_layers() - 1;
    ctrl_signed = rp_model_relu(last, 0) ? 8'h00 : 8'h02;
    read_cfg(cfg);
    sb.configure(cfg_ii, cfg_egress_periods, cfg_egress_step);
    u_fe.setup(seed, cfg_ii);
    $display("%s: seed %0d, II %0d, egress period %0d step %0d, net %s", test_name, seed, cfg_ii, cfg_egress_periods,
             cfg_egress_step, net);

    case (test_name)
      "dense_random": test_dense_random();
      "ecc_double": test_ecc_double();
      "missing_and_tags": test_missing_and_tags();
      "offphase_relock": test_offphase_relock();
      "reconfig": test_reconfig();
      "reset_traffic": test_reset_traffic();
      "upset_campaign": test_upset_campaign();
      default: $fatal(1, "FAIL: unknown test %s", test_name);
    endcase
    finish_test();
  end

  // WATCHDOG
  initial begin
    wait (max_cycles > 0);
    wait (cycle >= max_cycles);
    sb.check(0, $sformatf("watchdog: %0d cycles", max_cycles));
    finish_test();
  end

endmodule
