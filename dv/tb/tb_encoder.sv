module tb_encoder;

  import rp_pkg::*;
  import rp_sched_pkg::*;
  import rp_reg_pkg::*;
  import rp_scoreboard_pkg::*;

  localparam int GAIN_DATA_W = GAIN_WORD_W;
  localparam int LATENCY_LIMIT = 80;
  localparam int UTILIZATION_LIMIT = 75;  // percent of the MAC slots at II 32

`define RP_FLOP_TOP dut

  `include "rp_tb_setup.svh"

  // DUT
  logic [FE_W-1:0] fe_cells;
  logic fe_strobe;
  logic [TAG_W-1:0] fe_tag;
  logic [31:0] up_data;
  logic up_valid;
  logic up_first;
  logic sda_oe;
  logic alarm;
  logic scl;
  logic master_sda;
  logic sda_line;

  assign sda_line = master_sda & ~sda_oe;

  rp_encoder_top dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_fe_cells(fe_cells),
    .i_fe_strobe(fe_strobe),
    .i_fe_tag(fe_tag),
    .o_up_data(up_data),
    .o_up_valid(up_valid),
    .o_up_first(up_first),
    .i_scl(scl),
    .i_sda(sda_line),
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

  rp_i2c_master u_i2c (
    .i_clk(clk),
    .i_sda(sda_line),
    .o_scl(scl),
    .o_sda(master_sda)
  );

  `include "rp_tb_monitors.svh"
  `include "rp_flop_list.svh"

  `include "rp_trig_swap_model.svh"

  // TEST STATE
  string test_name;
  string net_path;
  int unsigned seed;
  longint max_cycles;
  bit uplink_quiet;
  int quiet_violations;

  // DIRECTED UPSETS BY FORCE
  logic [255:0] force_value;

`define RP_FORCE_FLIP(path, bit_sel) \
  begin \
    force_value = 256'(path) ^ (256'(1) << bit_sel); \
    force path = force_value[$bits(path)-1:0]; \
    #1 release path; \
  end

`define RP_FORCE_COPY(path, copy, bit_sel) \
  case (copy) \
    0: `RP_FORCE_FLIP(path.copy0_r, bit_sel) \
    1: `RP_FORCE_FLIP(path.copy1_r, bit_sel) \
    default: `RP_FORCE_FLIP(path.copy2_r, bit_sel) \
  endcase

  localparam int FORCE_PENDING = 3;  // force request of the pending correction record, after the sequencer counters

  task automatic force_sequencer(int counter, int copy, int bit_sel);
    bd_request('{op: BD_BENCH, index: counter, which: copy, bit_sel: bit_sel, default: 0});
  endtask

  task automatic force_pending(int copy, int bit_sel);
    bd_request('{op: BD_BENCH, index: FORCE_PENDING, which: copy, bit_sel: bit_sel, default: 0});
  endtask

  // Forces of the write service that only this bench makes
  task automatic bench_write(bd_request_t request);
    int copy = request.which;
    int bit_sel = request.bit_sel;
    case (request.index)
      0: `RP_FORCE_COPY(`RP_BD_CORE.u_seq_swap.u_sequencer.u_phase, copy, bit_sel)
      1: `RP_FORCE_COPY(`RP_BD_CORE.u_seq_swap.u_sequencer.u_period, copy, bit_sel)
      2: `RP_FORCE_COPY(`RP_BD_CORE.u_seq_swap.u_sequencer.u_elapsed, copy, bit_sel)
      FORCE_PENDING: `RP_FORCE_COPY(`RP_BD_MEM(0, 0).u_maint.u_pend, copy, bit_sel)
      default: $fatal(1, "FAIL: no bench write %0d", request.index);
    endcase
  endtask

  // UPLINK QUIET CHECK
  always @(negedge clk)
    if (uplink_quiet && up_valid === 1'b1) begin
      quiet_violations++;
      sb.check(0, $sformatf("uplink word %h at cycle %0d after reset", up_data, cycle));
    end

  always @(negedge clk) if (sb != null) sb.tick(cycle);

  // SOFT RESET
  longint soft_reset_at = -1;
  int soft_resets;

  always @(negedge clk)
    if (bd_soft_reset()) begin
      soft_reset_at = cycle;
      soft_resets++;
    end

  // GATE-LEVEL VECTORS
  // Configures the registers and the gain table over I2C and the tile memories by backdoor,
  // then runs a few frames. With +vectors=DIR it writes the inputs of every cycle and the
  // packets that the model expects, for the netlist testbench to replay.
  int vector_stim;
  int vector_expect;
  int unsigned vector_seq;

  always @(posedge clk)
    if (vector_stim != 0) begin
      $fdisplay(vector_stim, "%b %b %h %h %b %b", rst_n, fe_strobe, fe_tag, fe_cells, scl, master_sda);
      if (sb != null)
        foreach (sb.pending[i])
          if (sb.pending[i].seq == vector_seq) begin
            logic [31:0] words[5];
            words[0] = {8'hA5, sb.pending[i].tag, 12'h000, sb.pending[i].flags};
            for (int n = 0; n < LATENTS; n++) words[1+n/4][8*(n%4)+:8] = sb.pending[i].latent[n];
            $fdisplay(vector_expect, "%h %h %h %h %h", words[0], words[1], words[2], words[3], words[4]);
            vector_seq++;
          end
    end

  // UPLINK CAPTURE
  logic [31:0] capture_words[$];
  bit capture_first[$];
  bit capture_on;
  logic cut_sample;
  int cut_cover_hits;

  always @(negedge clk)
    if (capture_on && up_valid === 1'b1) begin
      capture_words.push_back(up_data);
      capture_first.push_back(up_first);
    end

  // Same event as cp_reset_cuts_packet, counted here so that the test shows it
  always @(posedge clk) begin
    if (!rst_n && cut_sample) cut_cover_hits++;
    cut_sample <= rst_n && up_valid && !up_first;
  end

  // STATE TRAIL FOR THE DRAIN TESTS
  seq_state_e state_trail[$];

  always @(negedge clk)
    if (state_trail.size() == 0 || bd_state() != state_trail[$]) state_trail.push_back(seq_state_e'(bd_state()));

  // MAINTENANCE SLOTS AND MEMORY ANSWERS
  // Slots as the tiles receive them, with their scrub addresses, and the array's answer to a
  // memory command. The copies are voted, as the tiles vote them.
`define RP_BD_SLOT(copy) `RP_BD_CORE.u_array.i_sync_maint[copy]
`define RP_BD_VOTE(signal) (2 * $countones(`RP_BD_CORE.u_array.signal) > $bits(`RP_BD_CORE.u_array.signal))
  bit slot_trace_on;
  longint slot_cycles[$];
  int slot_addrs[$];

  always @(negedge clk)
    if (slot_trace_on && int'(`RP_BD_SLOT(0).slot) + int'(`RP_BD_SLOT(1).slot) + int'(`RP_BD_SLOT(2).slot) >= 2) begin
      slot_cycles.push_back(cycle);
      slot_addrs.push_back(`RP_BD_SLOT(0).addr == `RP_BD_SLOT(1).addr ? int'(`RP_BD_SLOT(0).addr) : int'(`RP_BD_SLOT(2).addr));
    end

  typedef struct packed {
    bit ue;
    bit ce;
    bit refused;
    bit done;
  } mem_answer_t;

  function automatic mem_answer_t bd_mem_answer();
    return '{ue: `RP_BD_VOTE(o_mem_ue), ce: `RP_BD_VOTE(o_mem_ce), refused: `RP_BD_VOTE(o_mem_refused),
             done: `RP_BD_VOTE(o_mem_done)};
  endfunction

  // RUN AND REPORT
  task automatic finish_test();
    int failed = sb.report(test_name);
    if (failed == 0) begin
      $display("PASS: %s", test_name);
      $finish;
    end else $fatal(1, "FAIL: %s", test_name);
  endtask

  // TEST PROGRAM
  class rp_tests;
    `include "rp_tb_steps.svh"

    `include "rp_tb_host.svh"

    `include "rp_bank.svh"

    // SEQUENCING HELPERS
    task automatic bring_up();
      apply_reset(4);
      wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT");
      load_configuration();
      arm();
    endtask

    task automatic drain();
      longint limit = cycle + sb.timeout + 8;
      while (sb.pending.size() > 0 && cycle < limit) @(negedge clk);
      repeat (8) @(negedge clk);
    endtask

    task automatic check_counter(int index, int expected, string name);
      int value = bd_counter(index);
      if (value < 0) sb.check(0, $sformatf("counter %s has no index %0d", name, index));
      else sb.check(value == expected, $sformatf("counter %s is %0d, expected %0d", name, value, expected));
    endtask

    // CODEWORDS
    function automatic sched_word_t sched_fields(int tile, int step);
      return sched_word_t'(sched_image[tile][step][SCHED_DATA_W-1:0]);
    endfunction

    function automatic wgt_data_t wgt_fields(int tile, int step);
      return wgt_data_t'(wgt_image[tile][step][WGT_DATA_W-1:0]);
    endfunction

    function automatic bit mac_step(int tile, int step);
      sched_word_t word = sched_fields(tile, step);
      return word.mac_en && word.mac_mode != MODE_ZERO;
    endfunction

    // The loaded words must be the codewords of their data
    function automatic void check_image_codes();
      int bad = 0;
      for (int t = 0; t < TILES; t++)
        for (int s = 0; s < STEPS; s++) begin
          if (MEM_W'(secded_encode(256'(sched_image[t][s][SCHED_DATA_W-1:0]), SCHED_DATA_W)) != sched_image[t][s]) bad++;
          if (MEM_W'(secded_encode(256'(wgt_image[t][s][WGT_DATA_W-1:0]), WGT_DATA_W)) != wgt_image[t][s]) bad++;
        end
      for (int k = 0; k < FE_WORDS; k++)
        if (GAIN_CODE_W'(secded_encode(256'(gain_image[k][GAIN_DATA_W-1:0]), GAIN_DATA_W)) != gain_image[k]) bad++;
      sb.check(bad == 0, $sformatf("%0d words of the configuration are not codewords of the check-bit rule", bad));
    endfunction

    // NETWORK FILE
    function automatic void net_tokens(string path, ref string tokens[$]);
      int fd = $fopen(path, "r");
      string line;
      string token;
      tokens.delete();
      if (fd == 0) $fatal(1, "FAIL: cannot open network %s", path);
      while ($fgets(line, fd) > 0) begin
        token = "";
        for (int i = 0; i < line.len(); i++) begin
          byte c = line.getc(i);
          if (c == "#") break;
          if (c == " " || c == "\t" || c == "\n" || c == "\r") begin
            if (token.len() > 0) tokens.push_back(token);
            token = "";
          end else token = {token, string'(c)};
        end
        if (token.len() > 0) tokens.push_back(token);
      end
      $fclose(fd);
    endfunction

    // MACs of the network with padding taps, and the products with a non-zero weight on real inputs
    function automatic void net_macs(string path, output int with_padding, output int nonzero);
      string tokens[$];
      int i = 0;
      with_padding = 0;
      nonzero = 0;
      net_tokens(path, tokens);
      while (i < tokens.size()) begin
        if (tokens[i] == "layer" && tokens[i+1] == "conv3x3s2") begin
          int in_ch = tokens[i+2].atoi();
          int in_h = tokens[i+3].atoi();
          int in_w = tokens[i+4].atoi();
          int out_ch = tokens[i+5].atoi();
          int out_h = (in_h - 1) / 2 + 1;
          int out_w = (in_w - 1) / 2 + 1;
          i += 7;  // past "weights"
          with_padding += out_ch * out_h * out_w * in_ch * 9;
          for (int k = 0; k < out_ch * in_ch * 9; k++) begin
            int ky = (k % 9) / 3;
            int kx = k % 3;
            int rows = 0;
            int columns = 0;
            for (int o = 0; o < out_h; o++) if (2 * o - 1 + ky >= 0 && 2 * o - 1 + ky < in_h) rows++;
            for (int o = 0; o < out_w; o++) if (2 * o - 1 + kx >= 0 && 2 * o - 1 + kx < in_w) columns++;
            if (tokens[i+k].atoi() != 0) nonzero += rows * columns;
          end
          i += out_ch * in_ch * 9;
        end else if (tokens[i] == "layer" && tokens[i+1] == "dense") begin
          int inputs = tokens[i+2].atoi();
          int outputs = tokens[i+3].atoi();
          i += 5;
          with_padding += inputs * outputs;
          for (int k = 0; k < inputs * outputs; k++) if (tokens[i+k].atoi() != 0) nonzero++;
          i += inputs * outputs;
        end else i++;
      end
    endfunction

    // Network and configuration with every gain 255 and every non-zero weight at +31 or -32
    function automatic int saturate_weight(int value);
      return value > 0 ? 31 : value < 0 ? -32 : 0;
    endfunction

    function automatic void write_saturated_net(string from, string to);
      string tokens[$];
      int fd;
      int i = 0;
      string section = "";
      int left = 0;
      net_tokens(from, tokens);
      fd = $fopen(to, "w");
      if (fd == 0) $fatal(1, "FAIL: cannot write %s", to);
      while (i < tokens.size()) begin
        string token = tokens[i];
        if (left > 0) begin
          if (section == "gain") token = "255";
          else if (section == "mask") token = "0";
          else if (section == "weights") token = $sformatf("%0d", saturate_weight(token.atoi()));
          left--;
        end else if (token == "gain" || token == "mask") begin
          section = token;
          left = CELLS;
        end else if (token == "weights") begin
          int back = i - 1;
          while (tokens[back] != "layer") back--;
          section = token;
          if (tokens[back+1] == "dense") left = tokens[back+2].atoi() * tokens[back+3].atoi();
          else left = tokens[back+2].atoi() * tokens[back+5].atoi() * 9;
        end else section = "";
        $fwrite(fd, "%s%s", token, left == 0 ? "\n" : " ");
        i++;
      end
      $fclose(fd);
    endfunction

    function automatic void saturate_image();
      for (int t = 0; t < TILES; t++)
        for (int s = 0; s < STEPS; s++) begin
          wgt_data_t word = wgt_fields(t, s);
          if (wgt_image[t][s] == '0) continue;
          for (int lane = 0; lane < LANES; lane++) word.weight[lane] = WGT_W'(saturate_weight(int'($signed(word.weight[lane]))));
          wgt_image[t][s] = MEM_W'(secded_encode(256'(word), WGT_DATA_W));
        end
      for (int k = 0; k < FE_WORDS; k++) begin
        logic [GAIN_DATA_W-1:0] data = '0;
        for (int j = 0; j < FE_CELLS; j++) data[GAIN_ENTRY_W*j+:GAIN_W] = 8'd255;
        gain_image[k] = GAIN_CODE_W'(secded_encode(256'(data), GAIN_DATA_W));
      end
    endfunction

    // FLOP LIST LOOKUP
    function automatic int flop_index(string name);
      for (int i = 0; i < FLOP_REGS; i++) if (flop_name[i] == name) return i;
      return -1;
    endfunction

    function automatic string tile_path(int tile);
      return $sformatf("u_core.u_array.g_row[%0d].g_col[%0d].u_tile", tile / COLS, tile % COLS);
    endfunction

    // TESTS
    task automatic test_dense_random();
      bring_up();
      u_fe.run(300);
      drain();
      check_counter(CNT_LOCKSTEP_ERRORS, 0, "LOCKSTEP_ERRORS");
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
          if (mac_step(t, s)) begin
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

    task automatic test_reconfig();
      longint avoid[$];
      longint stop;
      int invalid;

      bring_up();
      u_fe.run(30);

      // Clear RUN away from the accept and token read cycles
      avoid.push_back(slot(0) + 1);
      avoid.push_back(slot(0) + sb.read_offset);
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
      while (slot(header) + sb.header_offset - 4 <= cycle + 1) header++;
      reset_at = slot(header) + sb.header_offset - 4;
      wait_until(reset_at);
      rst_n = 0;
      uplink_quiet = 1;
      @(negedge clk);
      sb.check(sb.pending.size() > 0, "no frame in flight at reset");
      foreach (sb.pending[i])
        sb.check(sb.pending[i].strobe + sb.header_offset >= reset_at,
                 $sformatf("tag %0d should have left before reset", sb.pending[i].tag));
      $display("cycle %0d: reset with %0d frames in flight", cycle, sb.pending.size());
      sb.flush();
      u_up.flush();
      repeat (3) @(negedge clk);
      rst_n = 1;
      released = cycle;

      // Strobes right after reset and in INIT are dropped
      u_fe.stray_strobes(released + 2, 3);
      wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT after reset");
      check_counter(CNT_DROPPED, 3, "DROPPED");
      load_configuration();
      uplink_quiet = 0;
      sb.check(quiet_violations == 0, $sformatf("%0d uplink words after reset", quiet_violations));

      arm();
      u_fe.run(30);
      drain();
    endtask

    `include "rp_upsets.svh"

    task automatic test_upset_campaign();
      longint sram_hit[string];
      longint stop;
      int frames = UPSET_CYCLES / cfg_ii;
      bring_up();
      stop = cycle + UPSET_CYCLES;
      fork
        u_fe.run(frames);
        begin
          while (cycle + UPSET_SPACING < stop) begin
            repeat (UPSET_SPACING - 1) @(negedge clk);
            inject_upset(sram_hit);
          end
        end
      join
      drain();
      sb.check(alarm === 1'b0, "alarm raised by single upsets");

      // The upsets must have landed: the monitor sees copy disagreements and corrected words.
      sb.check(bd_counter(CNT_CONTROL_UPSETS) > 0, "no control upset counted");
      sb.check(bd_counter(CNT_CONFIG_UPSETS) > 0, "no configuration upset counted");
      sb.check(bd_counter(CNT_ECC_CORRECTED) > 0, "no corrected memory word counted");
      sb.check(bd_counter(CNT_ECC_UNCORRECTED) == 0, "uncorrectable word counted");
      $display("counters: control upsets %0d, configuration upsets %0d, corrected %0d",
               bd_counter(CNT_CONTROL_UPSETS), bd_counter(CNT_CONFIG_UPSETS),
               bd_counter(CNT_ECC_CORRECTED));
      foreach (upset_count[name]) $display("upsets: %0d in %s", upset_count[name], name);
    endtask

    // REFERENCE NETWORK FIGURES
    task automatic test_figures();
      int enabled = 0;
      int weighted = 0;
      int with_padding;
      int nonzero;
      int slots = TILES * LANES * cfg_ii;

      for (int t = 0; t < TILES; t++)
        for (int s = 0; s < cfg_ii - 1; s++)
          if (mac_step(t, s))
            for (int lane = 0; lane < LANES; lane++) begin
              enabled++;
              if (wgt_fields(t, s).weight[lane] != '0) weighted++;
            end
      net_macs(net_path, with_padding, nonzero);

      bring_up();
      u_fe.run(300);
      drain();

      sb.check(cfg_ii == 32, $sformatf("the figures are specified at II 32, the case runs at II %0d", cfg_ii));
      sb.check(sb.latency_max >= 0 && sb.latency_min == sb.latency_max,
               $sformatf("latency not constant: %0d to %0d cycles", sb.latency_min, sb.latency_max));
      sb.check(sb.latency_max <= LATENCY_LIMIT, $sformatf("latency %0d cycles, limit %0d", sb.latency_max, LATENCY_LIMIT));
      sb.check(100 * with_padding >= UTILIZATION_LIMIT * slots,
               $sformatf("%0d network MACs fill less than %0d%% of %0d slots", with_padding, UTILIZATION_LIMIT, slots));
      sb.check(weighted >= nonzero, $sformatf("the schedule executes %0d MACs with a non-zero weight, the network has %0d",
                                              weighted, nonzero));
      $display("figures: II %0d, latency %0d cycles on every one of %0d frames (limit %0d)", cfg_ii, sb.latency_max,
               sb.packets, LATENCY_LIMIT);
      $display("figures: utilization %.1f%% by the requirement's count (%0d network MACs incl. padding taps over %0d slots)",
               100.0 * with_padding / slots, with_padding, slots);
      $display("figures: executed %0d MAC-enabled lanes (%.1f%% of the slots), %0d of them with a non-zero weight; the network has %0d non-zero products on real inputs",
               enabled, 100.0 * enabled / slots, weighted, nonzero);
    endtask

    // Off-phase strobe OFFSET cycles after the expected one, or one cycle early for -1
    task automatic relock_after_offphase(int offset);
      int limit;

      bring_up();
      u_fe.run(20);
      if (offset < 0) u_fe.early();
      else u_fe.offphase(offset);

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
      check_counter(CNT_LOCKSTEP_ERRORS, 0, "LOCKSTEP_ERRORS");
    endtask

    // Double error in the weight word of a step without MAC
    task automatic test_ecc_nomac();
      int tile = -1;
      int addr = -1;

      for (int t = 0; t < TILES && tile < 0; t++)
        for (int s = FE_WORDS; s < cfg_ii - 1 && tile < 0; s++)
          if (!mac_step(t, s) && sched_image[t][s] != '0) begin
            tile = t;
            addr = s;
          end
      sb.check(tile >= 0, "configuration has no step that routes or requantizes without MAC");
      if (tile < 0) finish_test();
      $display("target: weight word tile %0d addr %0d (no MAC)", tile, addr);

      bring_up();
      fork
        u_fe.run(60);
      join_none
      plant_fault(tile, 1, addr, bit_flips(2, WGT_DATA_W + WGT_ECC_W), 20, 3, 1);
      wait fork;
      drain();
      sb.check(sb.ecc_exec.size() >= 3, $sformatf("only %0d uncorrectable executions booked", sb.ecc_exec.size()));
      sb.check(alarm === 1'b1, "alarm not raised by the uncorrectable weight word");
      sb.check(bd_counter(CNT_ECC_UNCORRECTED) > 0, "no uncorrectable word counted");
    endtask

    // One copy of a sequencer counter inverted in the middle of a frame, bit by bit
    task automatic test_seq_upset();
      string names[3] = '{"u_phase", "u_period", "u_elapsed"};
      int width[3];
      int hits = 0;
      int total = 0;

      foreach (names[n]) begin
        int index = flop_index($sformatf("u_core.u_seq_swap.u_sequencer.%s.copy0_r", names[n]));
        sb.check(index >= 0, $sformatf("sequencer register %s is not in the flop list", names[n]));
        width[n] = index >= 0 ? flop_width[index] : 0;
        total += 3 * width[n];
      end

      bring_up();
      fork
        u_fe.run(10 + total + 10);
        begin
          foreach (names[n])
            for (int copy = 0; copy < 3; copy++)
              for (int b = 0; b < width[n]; b++) begin
                wait_until(slot(10 + hits) + $urandom_range(1, cfg_ii - 2));
                force_sequencer(n, copy, b);
                hits++;
              end
        end
      join
      drain();
      $display("%0d sequencer counter upsets, one per frame", hits);
      sb.check(hits > 0, "no sequencer counter upset");
      sb.check(bd_counter(CNT_CONTROL_UPSETS) > 0, "no control upset counted");
      sb.check(alarm === 1'b0, "alarm raised by single-copy upsets");
    endtask

    // All cells at full scale, every gain 255 and every weight at +31 or -32
    task automatic test_saturation();
      string saturated = $sformatf("/tmp/rp_saturated_%0d_%0d.net", seed, $urandom);

      write_saturated_net(net_path, saturated);
      if (rp_model_load(saturated) != 0) $fatal(1, "FAIL: model cannot load %s", saturated);
      saturate_image();
      check_image_codes();
      begin
        int cells[CELLS];
        int latents[LATENTS];
        int railed = 0;
        foreach (cells[i]) cells[i] = MAX_CELL;
        rp_model_frame(cells, latents);
        foreach (latents[n]) railed += ctrl_signed[CTRL_LATENT_SIGNED] ? latents[n] == 8'h7f || latents[n] == 8'h80 :
                                                                          latents[n] == 0 || latents[n] == 8'hff;
        $display("full-scale frame: %0d of %0d latents at a rail of the model", railed, LATENTS);
      end
      u_fe.fill = MAX_CELL;
      bring_up();
      u_fe.run(20);
      u_fe.fill = -1;
      u_fe.run(20);
      drain();
    endtask

    // Reset in the middle of an uplink packet
    task automatic test_reset_cut();
      longint header;
      rp_frame victim;

      bring_up();
      u_fe.run(20);

      // Cut the first packet still to come after its third word
      header = -1;
      foreach (sb.pending[i])
        if (header < 0 && sb.pending[i].strobe + sb.header_offset > cycle + 2) begin
          victim = sb.pending[i];
          header = victim.strobe + sb.header_offset;
        end
      sb.check(header > 0, "no packet left to cut");
      if (header < 0) finish_test();
      u_up.expect_cut = 1;
      wait_until(header + 1);
      rst_n = 0;
      wait_until(header + 3);
      uplink_quiet = 1;
      @(negedge clk);
      $display("cycle %0d: reset cut the packet of tag %0d, %0d frames in flight", cycle, victim.tag, sb.pending.size());
      sb.check(u_up.cut_packets == 1 && u_up.cut_words == 3,
               $sformatf("%0d packets cut, the last after %0d words; expected one after 3", u_up.cut_packets, u_up.cut_words));
      sb.flush();
      u_up.flush();
      u_up.expect_cut = 0;
      repeat (3) @(negedge clk);
      rst_n = 1;

      wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT after reset");
      uplink_quiet = 0;
      sb.check(quiet_violations == 0, $sformatf("%0d uplink words after reset", quiet_violations));
      load_configuration();
      arm();
      u_fe.run(20);
      drain();
      sb.check(u_up.cut_packets == 1, $sformatf("%0d packets cut, one expected", u_up.cut_packets));
    endtask

    // Configuration over I2C, with one tile written by the host and the others by backdoor to keep the test short
    task automatic test_i2c_config();
      localparam int HOST_TILE = 5;
      logic [255:0] data;
      logic [GOLDEN_DATA_W-1:0] golden[FE_WORDS];
      byte unsigned bytes[$];
      byte unsigned status;
      int words = 0;
      int value;
      int first_count;
      int last_count;
      bit last_weight;
      int last_step;
      logic [MEM_W-1:0] code;

      u_i2c.fast_bus();
      apply_reset(4);
      wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT");
      staging = '{default: 8'h00};

      // REGISTERS
      bytes = '{8'(cfg_ii), 8'(cfg_egress_periods), 8'(cfg_egress_step)};
      host_write(ADDR_II, bytes, "datapath registers");
      host_read(ADDR_II, 3, bytes);
      sb.check(bytes[0] == cfg_ii && bytes[1] == cfg_egress_periods && bytes[2] == cfg_egress_step,
               $sformatf("datapath registers read back %0d %0d %0d", bytes[0], bytes[1], bytes[2]));
      host_read_byte(ADDR_ID, status);
      sb.check(status == ID_VALUE, $sformatf("ID %h", status));

      // TABLES
      for (int k = 0; k < FE_WORDS; k++) host_write_mem(MEM_KIND_GAIN, 0, k, 256'(gain_image[k][GAIN_DATA_W-1:0]), GAIN_DATA_W);
      for (int k = 0; k < FE_WORDS; k++) begin
        for (int j = 0; j < FE_CELLS; j++) golden[k][CELL_W*j+:CELL_W] = CELL_W'($urandom);
        host_write_mem(MEM_KIND_GOLDEN, 0, k, 256'(golden[k]), GOLDEN_DATA_W);
      end
      host_read_mem(MEM_KIND_GAIN, 0, 2, GAIN_DATA_W, data);
      sb.check(data == 256'(gain_image[2][GAIN_DATA_W-1:0]), "gain word 2 reads back different");
      host_read_mem(MEM_KIND_GOLDEN, 0, 1, GOLDEN_DATA_W, data);
      sb.check(data == 256'(golden[1]), "golden word 1 reads back different");

      // TILE MEMORIES
      for (int s = 0; s < STEPS; s++) begin
        if (sched_image[HOST_TILE][s] != '0) begin
          host_write_mem(MEM_KIND_SCHED, HOST_TILE, s, 256'(sched_image[HOST_TILE][s][SCHED_DATA_W-1:0]), SCHED_DATA_W);
          last_weight = 0;
          last_step = s;
          words++;
        end
        if (wgt_image[HOST_TILE][s] != '0) begin
          host_write_mem(MEM_KIND_WGT, HOST_TILE, s, 256'(wgt_image[HOST_TILE][s][WGT_DATA_W-1:0]), WGT_DATA_W);
          last_weight = 1;
          last_step = s;
          words++;
        end
      end
      sb.check(words > 0, $sformatf("tile %0d has no word to write", HOST_TILE));
      if (words == 0) finish_test();
      for (int s = 0; s < STEPS; s++) begin
        sb.check(bd_read_mem(HOST_TILE, 0, s) == sched_image[HOST_TILE][s],
                 $sformatf("schedule word %0d of tile %0d after the host write", s, HOST_TILE));
        sb.check(bd_read_mem(HOST_TILE, 1, s) == wgt_image[HOST_TILE][s],
                 $sformatf("weight word %0d of tile %0d after the host write", s, HOST_TILE));
      end

      // STAGING BYTES KEPT BY WRITE COMMANDS
      // The last loaded word goes once more to the same step of bank 1, with only MEM_ADDR
      // changed. Bank 1 is never run here and scrubs find a clean codeword there.
      check_staging("after the tile writes");
      code = last_weight ? wgt_image[HOST_TILE][last_step] : sched_image[HOST_TILE][last_step];
      bytes = '{8'(bd_word(1, last_step)), 8'(1 << MEM_CMD_WRITE)};
      host_write(ADDR_MEM_ADDR, bytes, "MEM_ADDR and MEM_CMD");
      host_read_byte(ADDR_MEM_STATUS, status);
      sb.check(status[MEM_STATUS_DONE] && !status[MEM_STATUS_REFUSED] && !status[MEM_STATUS_BUSY],
               $sformatf("cycle %0d: second write from one load: MEM_STATUS %b", cycle, status));
      sb.check(bd_read_mem(HOST_TILE, last_weight, last_step, 1) == code,
               $sformatf("cycle %0d: tile %0d %s word %0d of bank 1 holds %h, codeword of the loaded data %h", cycle,
                         HOST_TILE, last_weight ? "weight" : "schedule", last_step,
                         bd_read_mem(HOST_TILE, last_weight, last_step, 1), code));
      sb.check(bd_read_mem(HOST_TILE, last_weight, last_step, 0) == code,
               $sformatf("cycle %0d: tile %0d word %0d of bank 0 changed by the write to bank 1", cycle, HOST_TILE,
                         last_step));
      check_staging("after the second write from one load");

      for (int s = 0; s < STEPS; s++)
        if (sched_image[HOST_TILE][s] != '0) begin
          host_read_mem(MEM_KIND_SCHED, HOST_TILE, s, SCHED_DATA_W, data);
          sb.check(data == 256'(sched_image[HOST_TILE][s][SCHED_DATA_W-1:0]), $sformatf("schedule word %0d reads back different", s));
          break;
        end
      $display("tile %0d: %0d words written over I2C, the other tiles by backdoor", HOST_TILE, words);
      for (int t = 0; t < tile_count; t++)
        if (t != HOST_TILE)
          for (int s = 0; s < STEPS; s++) begin
            bd_write_mem(t, 0, s, sched_image[t][s]);
            bd_write_mem(t, 1, s, wgt_image[t][s]);
          end

      // RUN
      host_write_byte(ADDR_CTRL, ctrl_signed | 8'h01, "CTRL");
      wait_state(SEQ_ARMED, 64, "arm over I2C");
      sb.arm();
      armed_strobe = cycle + 3;
      u_fe.start_at(armed_strobe);
      u_fe.run(20);
      repeat (2) u_fe.missing();
      u_fe.run(10);
      u_fe.jump_tag(3);
      u_fe.run(10);
      drain();

      // COUNTERS AND STATUS
      // Every slot is empty from here on, so MISSING keeps counting
      host_read_counter(ADDR_CNT_TAG_ERRORS, value);
      sb.check(value == 1, $sformatf("TAG_ERRORS reads %0d, expected 1", value));
      host_read_counter(ADDR_CNT_DROPPED, value);
      sb.check(value == 0, $sformatf("DROPPED reads %0d, expected 0", value));
      host_read_counter(ADDR_CNT_ECC_UNCORRECTED, value);
      sb.check(value == 0, $sformatf("ECC_UNCORRECTED reads %0d, expected 0", value));
      host_read_byte(ADDR_STATUS, status);
      sb.check(status[STATUS_STATE_LSB+:STATUS_STATE_W] == SEQ_RUN && status[STATUS_INIT_DONE] && !status[STATUS_ALARM],
               $sformatf("STATUS %b in RUN", status));

      // The low byte read snapshots the high byte, so a carry between the two reads is not seen
      while (bd_counter(CNT_MISSING) < 240) @(negedge clk);
      first_count = bd_counter(CNT_MISSING);
      host_read_byte(ADDR_CNT_MISSING, status);
      last_count = bd_counter(CNT_MISSING);
      value = -1;
      for (int c = first_count; c <= last_count; c++) if (c % 256 == status) value = c;
      sb.check(value >= 0, $sformatf("MISSING low byte %0d while the counter went from %0d to %0d", status, first_count, last_count));
      while (bd_counter(CNT_MISSING) < (value / 256 + 1) * 256 + 2) @(negedge clk);
      host_read_byte(ADDR_CNT_MISSING + 1, status);
      sb.check(status == value / 256, $sformatf("MISSING high byte %0d after a carry, snapshot of %0d expected %0d", status,
                                                value, value / 256));
      $display("MISSING low byte read at %0d, high byte %0d after the carry to %0d", value, status, bd_counter(CNT_MISSING));

      u_fe.start_at(slot(int'((cycle - armed_strobe) / cfg_ii) + 3));
      u_fe.run(10);
      drain();
    endtask

    // SOFT RESET
    task automatic check_pulse(longint acted, int pulses);
      wait_until(acted + 2);
      sb.check(soft_resets == pulses + 1 && soft_reset_at >= acted - 1 && soft_reset_at <= acted + 1,
               $sformatf("soft reset pulse of the core at cycle %0d, S is %0d", soft_reset_at, acted));
    endtask

    task automatic check_soft_reset_state(string when);
      check_counter(CNT_MISSING, 0, "MISSING");
      check_counter(CNT_DROPPED, 0, "DROPPED");
      check_counter(CNT_TAG_ERRORS, 0, "TAG_ERRORS");
      check_counter(CNT_LOCKSTEP_ERRORS, 0, "LOCKSTEP_ERRORS");
      sb.check(tiles_differ(0) == 0 && bank_nonzero(1) == 0,
               $sformatf("%s: %0d words of bank 0 changed by soft reset, %0d of the empty bank 1 not zero", when,
                         tiles_differ(0), bank_nonzero(1)));
      sb.check(`RP_BD_CFG.u_ii.copy0_r == cfg_ii && `RP_BD_CFG.g_bank[0].u_egress_step.copy0_r == cfg_egress_step &&
               `RP_BD_CFG.g_bank[0].u_egress_periods.copy0_r == cfg_egress_periods,
               $sformatf("%s: datapath registers changed", when));
    endtask

    // Restarts traffic in phase with the frame of period 0, two periods ahead
    function automatic void resume_traffic();
      u_fe.start_at(slot(int'((cycle - armed_strobe) / cfg_ii) + 2));
    endfunction

    task automatic test_soft_reset();
      longint acted;
      longint started;
      int duration;
      int pulses;
      int offset;
      int cut;

      u_i2c.fast_bus();
      u_i2c.negedge_drive = 1;
      bring_up();
      u_fe.run(10);
      repeat (2) u_fe.missing();
      u_fe.jump_tag(4);
      u_fe.run(10);
      drain();

      // ALONE, with a strobe in cycle S that is accepted as period 0 without a tag gap
      pulses = soft_resets;
      started = cycle;
      command(CMD_SOFT_RESET, acted);
      duration = int'(acted - started);
      $display("cycle %0d: soft reset with no frame in flight", acted);
      sb.arm();
      armed_strobe = acted;
      u_fe.start_at(armed_strobe);
      u_fe.jump_tag(9);
      fork
        u_fe.run(20);
        begin
          check_pulse(acted, pulses);
          check_soft_reset_state("alone");
        end
      join
      drain();

      // A STROBE IN S-1 is neither accepted nor counted, and the block waits in ARMED
      pulses = soft_resets;
      command(CMD_SOFT_RESET, acted);
      u_fe.stray_strobes(acted - 1, 1);
      check_pulse(acted, pulses);
      repeat (cfg_ii) @(negedge clk);
      sb.check(bd_state() == SEQ_ARMED, $sformatf("state %0d after a soft reset in RUN, expected ARMED", bd_state()));
      check_soft_reset_state("strobe in S-1");
      arm_at(cycle + 3);
      u_fe.run(10);
      drain();

      // MID-TRAFFIC, with S on the third word of a packet
      pulses = soft_resets;
      cut = u_up.cut_packets;
      resume_traffic();
      offset = (sb.header_offset + 2) % cfg_ii;
      fork
        u_fe.run(duration / cfg_ii + 40);
        begin
          wait_until(slot(int'((cycle - armed_strobe) / cfg_ii) + 20) + ((offset - duration) % cfg_ii + cfg_ii) % cfg_ii);
          u_up.expect_cut = 1;
          command(CMD_SOFT_RESET, acted);
          sb.check((acted - armed_strobe) % cfg_ii == offset, $sformatf("S at cycle %0d of the period, aimed at %0d",
                                                                      (acted - armed_strobe) % cfg_ii, offset));
          wait_until(acted);
          $display("cycle %0d: soft reset with %0d frames in flight", acted, sb.pending.size());
          sb.check(sb.pending.size() > 0, "no frame in flight at the soft reset");
          @(negedge clk);
          sb.flush();
          sb.arm();
          u_up.flush();
          u_up.expect_cut = 0;
          check_pulse(acted, pulses);
          check_counter(CNT_MISSING, 0, "MISSING");
          repeat (4) @(negedge clk);
          check_counter(CNT_LOCKSTEP_ERRORS, 0, "LOCKSTEP_ERRORS");
        end
      join
      drain();
      sb.check(u_up.cut_packets == cut + 1 && u_up.cut_words == 3,
               $sformatf("%0d packets cut by the soft reset, the last after %0d words; expected one after 3",
                         u_up.cut_packets - cut, u_up.cut_words));
      $display("%0d soft reset pulses, %0d packets cut", soft_resets, u_up.cut_packets);
    endtask

    // SOFT RESET AROUND AN EXPECTED STROBE
    // S falls two cycles after the expected strobe at the pins, one cycle after it, on it and
    // one cycle before it, with the strobe there or missing. Every event classified before S is
    // cleared with the counters, the strobe of S-1 is not counted, the block is in ARMED after
    // S with nothing expected, and the first strobe at the pins in S or later starts period 0.
    task automatic soft_reset_slot_case(int distance, bit present);
      longint acted;
      longint started;
      longint target;
      int duration;
      int pulses;
      int frames;

      pulses = soft_resets;
      wait (!i2c_request);
      @(negedge clk);
      started = cycle;
      command(CMD_SOFT_RESET, acted);
      duration = int'(acted - started);
      check_pulse(acted, pulses);
      sb.flush();
      // The second write is aimed from here, so the first one must have left the bus
      wait (!i2c_request);
      arm_at(cycle + 3);
      frames = duration / cfg_ii + 2;
      target = slot(frames) + distance;
      fork
        begin
          u_fe.run(frames);
          if (present) u_fe.run(1);
          else u_fe.missing();
          u_fe.run(3);
        end
        begin
          pulses = soft_resets;
          wait_until(target - duration);
          command(CMD_SOFT_RESET, acted);
          sb.check(acted == target, $sformatf("S at cycle %0d, aimed at %0d", acted, target));
          wait_until(acted - 1);
          u_up.expect_cut = 1;
          wait_until(acted);
          @(negedge clk);
          for (int i = sb.pending.size() - 1; i >= 0; i--) if (sb.pending[i].strobe < acted) sb.pending.delete(i);
          sb.arm();
          u_up.flush();
          u_up.expect_cut = 0;
          sb.check(bd_state() == SEQ_ARMED, $sformatf("state %0d after S, expected ARMED", bd_state()));
          check_pulse(acted, pulses);
          @(negedge clk);
          check_counter(CNT_MISSING, 0, "MISSING after S");
          check_counter(CNT_DROPPED, 0, "DROPPED after S");
          check_counter(CNT_TAG_ERRORS, 0, "TAG_ERRORS after S");
          repeat (4) @(negedge clk);
          check_counter(CNT_LOCKSTEP_ERRORS, 0, "LOCKSTEP_ERRORS");
        end
      join
      $display("cycle %0d: soft reset %0d cycles after the expected strobe, strobe %s", acted, distance,
               present ? "present" : "missing");

      // the restarted run expects every strobe that followed, so nothing has been counted
      check_counter(CNT_MISSING, 0, "MISSING after the restart");
      check_counter(CNT_DROPPED, 0, "DROPPED after the restart");
      check_counter(CNT_TAG_ERRORS, 0, "TAG_ERRORS after the restart");
      drain();
    endtask

    task automatic test_soft_reset_slot();
      u_i2c.fast_bus();
      u_i2c.negedge_drive = 1;
      bring_up();
      u_fe.run(4);
      drain();
      for (int present = 0; present < 2; present++)
        for (int distance = 2; distance >= -1; distance--) soft_reset_slot_case(distance, present != 0);
      $display("%0d soft reset pulses, %0d packets cut", soft_resets, u_up.cut_packets);
    endtask

    task automatic arm_at(longint strobe);
      sb.arm();
      armed_strobe = strobe;
      u_fe.start_at(armed_strobe);
    endtask

    // SELF-TEST
    task automatic test_selftest();
      int cells[CELLS];
      byte unsigned status;
      logic [15:0] signature;
      int value;

      u_i2c.fast_bus();
      u_i2c.negedge_drive = 1;
      apply_reset(4);
      wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT");
      load_configuration();
      load_golden(cells);
      begin
        int latents[LATENTS];
        rp_model_frame(cells, latents);
        signature = 16'(rp_model_signature(latents));
      end
      write_signature(signature);
      $display("golden frame signature %h", signature);

      // Refused outside RUN
      host_write_byte(ADDR_CMD, 8'(1 << CMD_SELFTEST), "self-test command in CONFIG");
      host_read_byte(ADDR_STATUS, status);
      sb.check(status[STATUS_SELFTEST_REFUSED], $sformatf("STATUS %b after a self-test command in CONFIG", status));
      host_write_byte(ADDR_STATUS_CLR, 8'(1 << STATUS_SELFTEST_REFUSED), "STATUS_CLR");
      host_read_byte(ADDR_STATUS, status);
      sb.check(!status[STATUS_SELFTEST_REFUSED], $sformatf("STATUS %b after STATUS_CLR", status));

      // At full rate the golden frame displaces one front-end frame
      arm();
      run_selftest_pair(cells, signature);
      drain();
      check_selftest_pair_counters();
      host_read_counter(ADDR_CNT_TAG_ERRORS, value);
      sb.check(value == 0, $sformatf("TAG_ERRORS %0d, expected 0", value));
    endtask

    `include "rp_campaign.svh"

    task automatic campaign_sram(bit double_error, ref longint sram_hit[string]);
      tile_upset(double_error, sram_hit);
    endtask

    task automatic test_upset_full();
      longint stop;

      sb.check(FLOP_CLASS_BITS[FLOP_CLASS_CONTROL] > 0 && FLOP_CLASS_BITS[FLOP_CLASS_CONFIG] > 0 &&
               FLOP_CLASS_BITS[FLOP_CLASS_DATAPATH] > 0, "a flop class of the list is empty");
      bring_up();
      stop = cycle + UPSET_CYCLES;
      fork
        u_fe.run(UPSET_CYCLES / cfg_ii);
        campaign_run(stop, sb.timeout + 2 * cfg_ii);
      join
      wait (scrub_busy == 0);
      drain();

      campaign_report();
      for (int c = 0; c < CAMPAIGN_CLASSES; c++) $display("upsets: %0d %s", campaign_count[c], campaign_label[c]);
      $display("frames: %0d packets, %0d with the ECC flag, %0d corrupted by datapath upsets", sb.packets, sb.ecc_flagged,
               sb.corrupted);
    endtask

    // One copy of the pending correction record inverted around its rewrite, bit by bit
    task automatic test_upset_pending();
      localparam int TILE = 0;  // force_pending hits tile 0
      int copy = $urandom_range(0, 2);
      string name = $sformatf("%s.u_mem.u_maint.u_pend.copy%0d_r", tile_path(TILE), copy);
      int index = flop_index(name);
      int addr = -1;
      int period = 8;
      int trials = 0;
      int repaired = 0;
      int stray = 0;

      sb.check(index >= 0, $sformatf("%s is not in the flop list", name));
      if (index < 0) finish_test();
      for (int s = 0; s < cfg_ii - 1 && addr < 0; s++) if (sched_image[TILE][s] != '0) addr = s;
      sb.check(addr >= 0, $sformatf("tile %0d executes no schedule word", TILE));
      if (addr < 0) finish_test();

      bring_up();
      fork
        u_fe.run(8 + 3 * 7 * flop_width[index] + 8);
        for (int b = 0; b < flop_width[index]; b++)
          for (int offset = -4; offset <= 2; offset++) begin
            longint avoid[$];
            logic [MEM_W-1:0] flips = bit_flips(1, SCHED_DATA_W + SCHED_ECC_W);
            bit clean;

            // A single error found by the execution read becomes the pending correction
            avoid.push_back(exec_cycle(0, addr) - 2);
            wait_until(safe_cycle(slot(period), avoid));
            if (exec_cycle(period, addr) - 2 < cycle) period++;
            bd_write_mem(TILE, 0, addr, sched_image[TILE][addr] ^ flips);
            wait_until(exec_cycle(period, cfg_ii - 1) - 2 + offset);
            force_pending(copy, b);
            trials++;

            // Every other word keeps its contents, and the planted one is repaired within three periods
            wait_until(slot(period + 3));
            clean = 1;
            for (int s = 0; s < MEM_DEPTH; s++) begin
              if (s != addr && bd_read_mem(TILE, 0, s) != image_word(TILE, 0, s)) begin
                clean = 0;
                sb.check(0, $sformatf("bit %0d, offset %0d: schedule word %0d changed to %h", b, offset, s, bd_read_mem(TILE, 0, s)));
              end
              if (bd_read_mem(TILE, 1, s) != image_word(TILE, 1, s)) begin
                clean = 0;
                sb.check(0, $sformatf("bit %0d, offset %0d: weight word %0d changed to %h", b, offset, s, bd_read_mem(TILE, 1, s)));
              end
            end
            if (!clean) stray++;
            if (bd_read_mem(TILE, 0, addr) == sched_image[TILE][addr]) repaired++;
            else bd_write_mem(TILE, 0, addr, sched_image[TILE][addr]);
            period += 3;
          end
      join
      drain();
      $display("%s: %0d upsets around the rewrite of schedule word %0d, %0d repaired in time, %0d wrote another word", name,
               trials, addr, repaired, stray);
      sb.check(repaired == trials, $sformatf("%0d of %0d planted errors not repaired within three periods", trials - repaired, trials));
    endtask

    // GATE-LEVEL VECTORS
    task automatic test_gate_vectors();
      string dir;
      byte unsigned bytes[$];
      int frames;

      if (!$value$plusargs("frames=%d", frames)) frames = 4;
      if ($value$plusargs("vectors=%s", dir)) begin
        vector_stim = $fopen({dir, "/stimulus.txt"}, "w");
        vector_expect = $fopen({dir, "/expected.txt"}, "w");
        if (vector_stim == 0 || vector_expect == 0) $fatal(1, "FAIL: cannot write vectors to %s", dir);
      end
      u_i2c.fast_bus();
      u_i2c.negedge_drive = 1'b1;
      apply_reset(4);
      wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT");

      // The netlist testbench loads the same words into the SRAM macros at this line.
      if (vector_stim != 0) $fdisplay(vector_stim, "load");
      for (int t = 0; t < tile_count; t++)
        for (int s = 0; s < STEPS; s++) begin
          bd_write_mem(t, 0, s, sched_image[t][s]);
          bd_write_mem(t, 1, s, wgt_image[t][s]);
        end

      bytes = '{8'(cfg_ii), 8'(cfg_egress_periods), 8'(cfg_egress_step)};
      host_write(ADDR_II, bytes, "datapath registers");
      for (int k = 0; k < FE_WORDS; k++) host_write_mem(MEM_KIND_GAIN, 0, k, 256'(gain_image[k][GAIN_DATA_W-1:0]), GAIN_DATA_W);
      host_write_byte(ADDR_CTRL, ctrl_signed | 8'h01, "CTRL");
      wait_state(SEQ_ARMED, 64, "arm over I2C");
      sb.arm();
      armed_strobe = cycle + 3;
      u_fe.start_at(armed_strobe);
      u_fe.run(frames);
      drain();
      sb.check(vector_seq == sb.accepted || vector_stim == 0,
               $sformatf("%0d expected packets written for %0d frames", vector_seq, sb.accepted));
      if (vector_stim != 0) begin
        $fclose(vector_stim);
        $fclose(vector_expect);
        vector_stim = 0;
      end
    endtask

    // PROGRAM BANKS
    function automatic void bank_case_selected();
      check_image_codes();
    endfunction

    // Frames of the selected case on the active bank, started and stopped over I2C
    task automatic run_bank(string label);
      int packets = sb.packets;
      host_arm();
      u_fe.run(BANK_FRAMES);
      drain();
      sb.check(sb.pending.size() == 0 && sb.packets - packets == BANK_FRAMES,
               $sformatf("%s: %0d packets for %0d frames", label, sb.packets - packets, BANK_FRAMES));
      host_stop({"stop after ", label});
      $display("cycle %0d: %s: %0d frames on bank %0d, bit-exact", cycle, label, BANK_FRAMES, active_bank);
    endtask

    // Network A in bank 0 and network B in bank 1, run A, B and A again without loading the
    // memories again; the settings of each are written over I2C with the bank
    task automatic test_bank_select();
      localparam int HOST_TILE = 5;

      u_i2c.fast_bus();
      apply_reset(4);
      wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT");
      sb.check(nonzero_words() == 0, $sformatf("%0d tile words not zero after INIT", nonzero_words()));
      check_bank_reads(0, "after reset");

      // B into bank 1, two words of one tile over I2C
      select_case(net_b_path, cfg_b_path);
      settle_after_init();
      load_tiles(1);
      host_bank1_words(HOST_TILE);
      sb.check(tiles_differ(1) == 0, $sformatf("%0d words of bank 1 differ from %s", tiles_differ(1), cfg_b_path));

      // A into bank 0 with its settings by backdoor
      select_case(net_path, cfg_path);
      load_configuration(0);
      sb.check(tiles_differ(0) == 0, $sformatf("%0d words of bank 0 differ from %s", tiles_differ(0), cfg_path));
      check_bank_reads(0, "bank 0 loaded");
      run_bank("network A on bank 0");

      select_case(net_b_path, cfg_b_path);
      host_write_settings(1);
      check_bank_reads(1, "BANK 1 written");
      run_bank("network B on bank 1");
      sb.check(tiles_differ(1) == 0, $sformatf("%0d words of bank 1 changed by the run", tiles_differ(1)));

      select_case(net_path, cfg_path);
      host_write_settings(0);
      check_bank_reads(0, "BANK 0 written again");
      sb.check(tiles_differ(0) == 0, $sformatf("%0d words of bank 0 changed while bank 1 ran", tiles_differ(0)));
      run_bank("network A on bank 0 again");

      check_counter(CNT_LOCKSTEP_ERRORS, 0, "LOCKSTEP_ERRORS");
      check_counter(CNT_ECC_CORRECTED, 0, "ECC_CORRECTED");
      check_counter(CNT_ECC_UNCORRECTED, 0, "ECC_UNCORRECTED");
      check_counter(CNT_DROPPED, 0, "DROPPED");
      sb.check(sb.ecc_flagged == 0 && alarm === 1'b0, $sformatf("%0d frames with the ECC flag, alarm %b", sb.ecc_flagged,
                                                               alarm));
    endtask

    // BANK writes refused in RUN and above 1, frames unaffected
    task automatic test_bank_refused();
      byte unsigned refused_values[3] = '{8'd2, 8'h81, 8'hFF};

      bit traffic_stop = 0;

      u_i2c.fast_bus();
      bring_up();
      fork
        while (!traffic_stop) u_fe.run(1);
        begin
          wait_until(slot(8));
          host_write_byte(ADDR_BANK, 8'd1, "BANK 1 in RUN");
          sb.check(bd_state() == SEQ_RUN, $sformatf("state %0d at the BANK write, expected RUN", bd_state()));
          check_bank_reads(0, "BANK 1 written in RUN");
          check_refused(1, "BANK 1 written in RUN");
          host_write_byte(ADDR_BANK, 8'd0, "BANK 0 in RUN");
          check_bank_reads(0, "BANK 0 written in RUN");
          check_refused(1, "BANK 0 written in RUN");
          repeat (4 * cfg_ii) @(negedge clk);
          traffic_stop = 1;
        end
      join
      drain();
      check_counter(CNT_LOCKSTEP_ERRORS, 0, "LOCKSTEP_ERRORS");
      host_stop("stop after the writes in RUN");

      // Values above 1 in CONFIG
      foreach (refused_values[i]) begin
        host_write_byte(ADDR_BANK, refused_values[i], "BANK out of range");
        check_bank_reads(0, $sformatf("BANK %h written in CONFIG", refused_values[i]));
        check_refused(1, $sformatf("BANK %h written in CONFIG", refused_values[i]));
      end
      host_write_byte(ADDR_BANK, 8'd1, "BANK 1 in CONFIG");
      check_bank_reads(1, "BANK 1 written in CONFIG");
      check_refused(0, "BANK 1 written in CONFIG");
      host_write_byte(ADDR_BANK, 8'h03, "BANK 3 in CONFIG");
      check_bank_reads(1, "BANK 3 written over BANK 1");
      check_refused(1, "BANK 3 written over BANK 1");
      host_write_byte(ADDR_BANK, 8'd0, "BANK 0 in CONFIG");
      check_bank_reads(0, "BANK 0 written in CONFIG");
      check_refused(0, "BANK 0 written in CONFIG");

      run_bank("bank 0 after the refused writes");
      check_counter(CNT_ECC_UNCORRECTED, 0, "ECC_UNCORRECTED");
    endtask

    // A single and a double error planted in bank 1 while bank 0 runs: scrub finds both within
    // its pass bound, repairs the single one and counts the double one, and no frame is flagged
    task automatic test_bank_scrub();
      localparam int SINGLE_TILE = 3;
      localparam int DOUBLE_TILE = 12;
      int single_step = -1;
      int double_step = BANK_DEPTH - 1;  // the last word of the memory
      logic [MEM_W-1:0] single_clean;
      logic [MEM_W-1:0] double_clean;
      logic [MEM_W-1:0] single_flip;
      logic [MEM_W-1:0] double_flips;
      int corrected_before;
      int uncorrected_before;
      int corrected_after;
      int uncorrected_after;
      longint exited;
      longint planted;
      longint limit;
      longint found_single = -1;
      longint repaired = -1;
      longint found_double = -1;
      bit traffic_stop = 0;
      logic [255:0] data;
      byte unsigned status;

      u_i2c.fast_bus();
      apply_reset(4);
      wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT");
      select_case(net_b_path, cfg_b_path);
      settle_after_init();
      load_tiles(1);
      for (int s = 0; s < STEPS && single_step < 0; s++) if (sched_image[SINGLE_TILE][s] != '0) single_step = s;
      sb.check(single_step >= 0, $sformatf("tile %0d of %s has no schedule word", SINGLE_TILE, cfg_b_path));
      if (single_step < 0) finish_test();
      single_clean = bd_read_mem(SINGLE_TILE, 0, single_step, 1);
      double_clean = bd_read_mem(DOUBLE_TILE, 1, double_step, 1);
      single_flip = bit_flips(1, SCHED_DATA_W + SCHED_ECC_W);
      double_flips = bit_flips(2, WGT_DATA_W + WGT_ECC_W);

      select_case(net_path, cfg_path);
      load_configuration(0);
      arm();
      fork
        while (!traffic_stop) u_fe.run(1);
        begin
          wait_until(slot(4) + cfg_ii / 2);
          corrected_before = bd_counter(CNT_ECC_CORRECTED);
          uncorrected_before = bd_counter(CNT_ECC_UNCORRECTED);
          bd_write_mem(SINGLE_TILE, 0, single_step, single_clean ^ single_flip, 1);
          bd_write_mem(DOUBLE_TILE, 1, double_step, double_clean ^ double_flips, 1);
          planted = cycle;
          limit = planted + longint'(SCRUB_PASS + 2) * cfg_ii;
          $display("cycle %0d: bank 1 schedule word %0d of tile %0d flipped by %h, weight word %0d of tile %0d by %h", cycle,
                   single_step, SINGLE_TILE, single_flip, double_step, DOUBLE_TILE, double_flips);
          while ((found_single < 0 || repaired < 0 || found_double < 0) && cycle < limit + 4 * cfg_ii) begin
            @(negedge clk);
            if (found_single < 0 && bd_counter(CNT_ECC_CORRECTED) > corrected_before) found_single = cycle;
            if (repaired < 0 && bd_read_mem(SINGLE_TILE, 0, single_step, 1) == single_clean) repaired = cycle;
            if (found_double < 0 && bd_counter(CNT_ECC_UNCORRECTED) > uncorrected_before) found_double = cycle;
          end
          corrected_after = bd_counter(CNT_ECC_CORRECTED);
          uncorrected_after = bd_counter(CNT_ECC_UNCORRECTED);
          exited = cycle;
          repeat (4 * cfg_ii) @(negedge clk);
          traffic_stop = 1;
        end
      join
      drain();

      $display("single error counted after %0d periods, repaired after %0d; double error counted after %0d periods (bound %0d)",
               found_single < 0 ? -1 : (found_single - planted) / cfg_ii, repaired < 0 ? -1 : (repaired - planted) / cfg_ii,
               found_double < 0 ? -1 : (found_double - planted) / cfg_ii, SCRUB_PASS);
      sb.check(found_single >= 0 && found_single <= limit,
               $sformatf("single error in bank 1 not counted within %0d periods", SCRUB_PASS + 2));
      sb.check(repaired >= 0 && repaired <= limit + 3 * cfg_ii,
               $sformatf("single error in bank 1 not repaired within %0d periods", SCRUB_PASS + 5));
      sb.check(found_double >= 0 && found_double <= limit,
               $sformatf("double error in bank 1 not counted within %0d periods", SCRUB_PASS + 2));
      // Counted once each; the double error is read again only a pass later, which takes at least
      // MEM_DEPTH * 2 slots
      sb.check(corrected_after - corrected_before == 1, $sformatf("ECC_CORRECTED counted %0d, expected 1",
                                                                  corrected_after - corrected_before));
      sb.check(uncorrected_after - uncorrected_before == 1 ||
               (uncorrected_after - uncorrected_before == 2 && exited - found_double >= longint'(2 * MEM_DEPTH) * cfg_ii),
               $sformatf("ECC_UNCORRECTED counted %0d, expected 1", uncorrected_after - uncorrected_before));
      sb.check(bd_read_mem(DOUBLE_TILE, 1, double_step, 1) == (double_clean ^ double_flips),
               "the uncorrectable word of bank 1 was rewritten");
      sb.check(sb.ecc_flagged == 0, $sformatf("%0d frames with the ECC flag", sb.ecc_flagged));
      sb.check(alarm === 1'b0, "alarm raised by an uncorrectable word that is not executed");
      host_read_byte(ADDR_STATUS, status);
      sb.check(!status[STATUS_ALARM] && !status[STATUS_STUCK], $sformatf("STATUS %b after scrub", status));

      // Read back over I2C in CONFIG
      host_stop("stop after scrub");
      host_read_mem(MEM_KIND_SCHED, SINGLE_TILE, single_step, SCHED_DATA_W, data, 1);
      sb.check(data == 256'(single_clean[SCHED_DATA_W-1:0]) && !mem_status_seen[MEM_STATUS_CE] &&
               !mem_status_seen[MEM_STATUS_UE],
               $sformatf("repaired word reads %h, MEM_STATUS %b; expected %h and no error", data, mem_status_seen,
                         single_clean[SCHED_DATA_W-1:0]));
      host_read_mem(MEM_KIND_WGT, DOUBLE_TILE, double_step, WGT_DATA_W, data, 1);
      sb.check(mem_status_seen[MEM_STATUS_UE], $sformatf("uncorrectable word read with MEM_STATUS %b", mem_status_seen));
      bd_write_mem(DOUBLE_TILE, 1, double_step, double_clean, 1);
    endtask

    `include "rp_control_tests_encoder.svh"

    `include "rp_swap_tests.svh"

    `include "rp_swap_tests_encoder.svh"

    `include "rp_trig_swap_helpers.svh"

    `include "rp_swap_control_tests.svh"

    `include "rp_swap_meet_tests.svh"

    `include "rp_swap_campaign.svh"

    `include "rp_swap_campaign_encoder.svh"

    `include "rp_mem_slot_tests.svh"

    `include "rp_start_tests.svh"


    // RUN
    task automatic run();
      string cfg;
      int last;

      if (!$value$plusargs("cfg=%s", cfg)) cfg = "dv/tests/cases/dense64.cfg";
      if (rp_model_load(net_path) != 0) $fatal(1, "FAIL: model cannot load %s", net_path);
      last = rp_model_layers() - 1;
      ctrl_signed = rp_model_relu(last, 0) ? 8'h00 : 8'h02;
      cfg_path = cfg;
      bank_cases();
      read_cfg(cfg);
      sb.configure(cfg_ii, cfg_egress_periods, cfg_egress_step);
      check_image_codes();
      u_fe.setup(seed, cfg_ii);
      $display("%s: seed %0d, II %0d, egress period %0d step %0d, net %s", test_name, seed, cfg_ii, cfg_egress_periods,
               cfg_egress_step, net_path);
      case (test_name)
        "dense_random": test_dense_random();
        "ecc_double": test_ecc_double();
        "missing_and_tags": test_missing_and_tags();
        "offphase_relock": relock_after_offphase(-1);
        "offphase_mid": relock_after_offphase(cfg_ii / 2);
        "reconfig": test_reconfig();
        "reset_traffic": test_reset_traffic();
        "upset_campaign": test_upset_campaign();
        "figures": test_figures();
        "ecc_nomac": test_ecc_nomac();
        "seq_upset": test_seq_upset();
        "saturation": test_saturation();
        "reset_cut": test_reset_cut();
        "i2c_config": test_i2c_config();
        "upset_full": test_upset_full();
        "upset_pending": test_upset_pending();
        "selftest": test_selftest();
        "soft_reset": test_soft_reset();
        "soft_reset_slot": test_soft_reset_slot();
        "gate_vectors": test_gate_vectors();
        "bank_select": test_bank_select();
        "bank_refused": test_bank_refused();
        "bank_scrub": test_bank_scrub();
        "swap_refnet": test_swap_refnet();
        "swap_once": test_swap_once(200);
        "swap_refused": test_swap_refused();
        "swap_fault": test_swap_fault();
        "swap_cancel_config": test_swap_cancel_config();
        "swap_cancel_offphase": test_swap_cancel_offphase();
        "swap_shadow_access": test_swap_shadow_access();
        "swap_meet_reset_pending": test_swap_meet_reset_pending();
        "swap_meet_reset_prologue": test_swap_meet_reset_prologue();
        "swap_meet_config_prologue": test_swap_meet_config_prologue();
        "swap_meet_ecc_prologue": test_swap_meet_ecc_prologue();
        "swap_meet_selftest": test_swap_meet_selftest();
        "swap_upset_full": test_swap_upset_full();
        "mem_slot_phase": test_mem_slot_phase();
        "config_start": test_config_start();
        "reset_cut_words", "drain_stop", "reset_sync_upset", "mem_response_upset", "selftest_golden_ecc",
            "selftest_golden_double":
          run_control_test(test_name);
        default: $fatal(1, "FAIL: unknown test %s", test_name);
      endcase
    endtask
  endclass

  rp_tests tests;

  initial begin
    sb = new();
    tests = new();
    if (!$value$plusargs("test=%s", test_name)) test_name = "dense_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("net=%s", net_path)) net_path = "dv/tests/cases/dense64.net";
    // Every process has a generator of its own in this simulator, seeded when the process
    // starts, so $urandom(seed) alone reaches neither this process nor the ones it forks. The
    // test runs in this process, so its draws follow from the seed alone.
    void'($urandom(seed));
    process::self().srandom(seed);
    tests.run();
    finish_test();
  end

  // COVER POINTS
  logic [2:0] seq_state;
  logic soft_reset;

  assign seq_state = bd_state();
  assign soft_reset = bd_soft_reset();

  cp_uplink_packet: cover property (@(posedge clk) up_valid && up_first);
  cp_alarm_raised: cover property (@(posedge clk) $rose(alarm));
  cp_state_drain: cover property (@(posedge clk) seq_state == SEQ_DRAIN);
  cp_state_stopping: cover property (@(posedge clk) seq_state == SEQ_STOPPING);
  cp_reset_in_run: cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(seq_state) == SEQ_RUN);
  cp_reset_cuts_packet: cover property (@(posedge clk) !rst_n && $past(rst_n && up_valid && !up_first));
  cp_strobe_after_reset: cover property (@(posedge clk) fe_strobe && rst_n && (!$past(rst_n, 2) || !$past(rst_n, 3)));
  cp_soft_reset_in_run: cover property (@(posedge clk) soft_reset && $past(seq_state) == SEQ_RUN);
  cp_i2c_target_drives: cover property (@(posedge clk) sda_oe);

  // WATCHDOG
  initial begin
    wait (max_cycles > 0);
    wait (cycle >= max_cycles);
    sb.check(0, $sformatf("watchdog: %0d cycles", max_cycles));
    finish_test();
  end

endmodule
