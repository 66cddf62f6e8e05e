module tb_trigger;

  import rp_pkg::*;
  import rp_sched_pkg::*;
  import rp_reg_pkg::*;
  import rp_scoreboard_pkg::*;
  import rp_trigger_pkg::*;

  localparam int SCORER_BYTES = 2 * LATENTS + 3;
  localparam int CALIBRATION_FRAMES = 64;
  localparam int RAW_STATUS_BUSY = 5;

  `include "rp_tb_setup.svh"

  int missing_after = LATENCY_LIMIT + RAW_SLACK + 16;  // last input word to a missing decision

  // DUT
  logic [FE_W-1:0] fe_cells;
  logic fe_strobe;
  logic [TAG_W-1:0] fe_tag;
  logic scl;
  logic master_sda;
  logic sda_oe;
  logic sda_line;
  logic alarm;
  logic trig_valid;
  logic trig_bit;
  logic [TAG_W-1:0] trig_tag;
  logic [7:0] trig_score;
  logic [TRIG_FLAGS_W-1:0] trig_flags;
  logic [15:0] ro_data;
  logic ro_valid;
  logic ro_ready;
  logic ro_first;
  logic ro_last;

  assign sda_line = master_sda & ~sda_oe;

  rp_trigger_top dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_fe_cells(fe_cells),
    .i_fe_strobe(fe_strobe),
    .i_fe_tag(fe_tag),
    .i_scl(scl),
    .i_sda(sda_line),
    .o_sda_oe(sda_oe),
    .i_i2c_addr(3'd0),
    .o_alarm(alarm),
    .o_trig_valid(trig_valid),
    .o_trig_bit(trig_bit),
    .o_trig_tag(trig_tag),
    .o_trig_score(trig_score),
    .o_trig_flags(trig_flags),
    .o_ro_data(ro_data),
    .o_ro_valid(ro_valid),
    .i_ro_ready(ro_ready),
    .o_ro_first(ro_first),
    .o_ro_last(ro_last)
  );

  rp_fe_driver u_fe (
    .i_clk(clk),
    .i_cycle(cycle),
    .o_fe_cells(fe_cells),
    .o_fe_strobe(fe_strobe),
    .o_fe_tag(fe_tag)
  );

  rp_trigger_monitor u_trig (
    .i_clk(clk),
    .i_cycle(cycle),
    .i_trig_valid(trig_valid),
    .i_trig_bit(trig_bit),
    .i_trig_tag(trig_tag),
    .i_trig_score(trig_score),
    .i_trig_flags(trig_flags)
  );

  rp_readout_monitor u_ro (
    .i_clk(clk),
    .i_cycle(cycle),
    .i_ro_data(ro_data),
    .i_ro_valid(ro_valid),
    .i_ro_first(ro_first),
    .i_ro_last(ro_last),
    .o_ro_ready(ro_ready)
  );

  rp_i2c_master u_i2c (
    .i_clk(clk),
    .i_sda(sda_line),
    .o_scl(scl),
    .o_sda(master_sda)
  );

  `include "rp_tb_monitors.svh"

  // TEST STATE
  string test_name;
  string net_path;
  int unsigned seed;
  int unsigned scorer_state;
  longint max_cycles;
  int ready_percent;

  // RAW FRAME CAPTURE AT THE PINS
  int capture_cells[CELLS];
  int capture_words = -1;
  longint capture_strobe;
  logic [TAG_W-1:0] capture_tag;

  always @(posedge clk) begin
    if (capture_words < 0 && fe_strobe === 1'b1) begin
      capture_words = 0;
      capture_strobe = cycle;
      capture_tag = fe_tag;
    end
    if (capture_words >= 0) begin
      for (int j = 0; j < FE_CELLS; j++) capture_cells[FE_CELLS*capture_words+j] = int'(fe_cells[CELL_W*j+:CELL_W]);
      capture_words++;
      if (capture_words == FE_WORDS) begin
        capture_words = -1;
        foreach (sb.pending[i])
          if (sb.pending[i].strobe == capture_strobe && sb.pending[i].tag == capture_tag) begin
            tsb.arrive(capture_tag, capture_strobe, capture_cells);
            break;
          end
      end
    end
  end

  always @(negedge clk) if (tsb != null) tsb.tick(cycle, missing_after);

`define RP_FLOP_TOP dut
  `include "rp_flop_list_trigger.svh"

  `include "rp_trig_swap_model.svh"

  // VARIANT BACKDOOR
  localparam int BENCH_VARIANT_FLIP = 0;
  localparam int BENCH_RAW_FLIP = 1;
  localparam int BENCH_RAW_ROW = 2;

`define RP_UP_VARIANT_REG_PATH(which_sel) \
  case (which_sel) \
    0: `RP_UP_ACTION(dut.u_scorer.u_ctrl) \
    1: `RP_UP_ACTION(dut.u_scorer.g_bank[0].u_shift) \
    2: `RP_UP_ACTION(dut.u_scorer.g_bank[0].u_threshold) \
    3: `RP_UP_ACTION(dut.u_scorer.g_bank[1].u_prescale) \
    4: `RP_UP_ACTION(dut.u_scorer.g_bank[0].g_cfg[3].u_mean) \
    5: `RP_UP_ACTION(dut.u_scorer.g_bank[1].g_cfg[11].u_weight) \
    6: `RP_UP_ACTION(dut.u_raw_pipe.u_free) \
    7: `RP_UP_ACTION(dut.u_raw_pipe.u_wr) \
    8: `RP_UP_ACTION(dut.u_raw_pipe.u_readout.u_ctrl) \
    9: `RP_UP_ACTION(dut.u_raw_pipe.u_records.u_ptr) \
    default: `RP_UP_ACTION(dut.u_raw_pipe.u_derand.u_ptr) \
  endcase

  function automatic int variant_register_width(int which);
`define RP_UP_ACTION(path) return $bits(path.copy0_r);
    `RP_UP_VARIANT_REG_PATH(which)
`undef RP_UP_ACTION
  endfunction

  // RAW STORE
  localparam int RAW_DEPTH = 256;
  localparam int RAW_ROW_W = 176;  // three banks of 64, 64 and 48 bits
  localparam int RAW_CODE_W = FE_W + 9;

  function automatic logic [RAW_ROW_W-1:0] raw_row_read(int addr);
    return {dut.u_raw_pipe.u_store.g_bank[2].u_ram.mem_r[addr], dut.u_raw_pipe.u_store.g_bank[1].u_ram.mem_r[addr],
            dut.u_raw_pipe.u_store.g_bank[0].u_ram.mem_r[addr]};
  endfunction

  task automatic raw_row_write(int addr, logic [RAW_ROW_W-1:0] row);
    bd_request('{op: BD_BENCH, index: BENCH_RAW_ROW, addr: addr, data: 256'(row), default: 0});
  endtask

  // The store's array path is given at build time (+define+RP_BD_RAW_MEM=...), because it is not
  // visible from the ports. Every word of that one array is hit, so the test needs no slot map.
`ifdef RP_BD_RAW_MEM
  task automatic bd_raw_flip(int bits, output int words);
    words = 0;
    foreach (`RP_BD_RAW_MEM[a]) words++;
    bd_request('{op: BD_BENCH, index: BENCH_RAW_FLIP, bit_sel: bits, default: 0});
  endtask

  task automatic raw_flip_all(int bits);
    foreach (`RP_BD_RAW_MEM[a])
      for (int b = 0; b < bits; b++) `RP_BD_RAW_MEM[a][b] = ~`RP_BD_RAW_MEM[a][b];
  endtask
`else
  task automatic bd_raw_flip(int bits, output int words);
    sb.check(0, $sformatf("raw store array unknown, %0d-bit errors not planted (define RP_BD_RAW_MEM)", bits));
    words = 0;
  endtask

  task automatic raw_flip_all(int bits);
  endtask
`endif

  // Writes of the write service that only this bench makes
  task automatic bench_write(bd_request_t request);
    int copy_sel = request.addr;
    int bit_sel = request.bit_sel;
    case (request.index)
      BENCH_VARIANT_FLIP: begin
`define RP_UP_ACTION(path) `RP_UP_FLIP(path)
        `RP_UP_VARIANT_REG_PATH(request.which)
`undef RP_UP_ACTION
      end
      BENCH_RAW_FLIP: raw_flip_all(request.bit_sel);
      BENCH_RAW_ROW: begin
        dut.u_raw_pipe.u_store.g_bank[0].u_ram.mem_r[request.addr] = request.data[63:0];
        dut.u_raw_pipe.u_store.g_bank[1].u_ram.mem_r[request.addr] = request.data[127:64];
        dut.u_raw_pipe.u_store.g_bank[2].u_ram.mem_r[request.addr] = request.data[175:128];
      end
      default: $fatal(1, "FAIL: no bench write %0d", request.index);
    endcase
  endtask

  // RUN AND REPORT
  task automatic finish_test();
    int failed;

    tsb.report(test_name);
    failed = sb.report(test_name);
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

    `include "rp_upsets.svh"

    // One copy of a triplicated register of the scorer or the raw pipe
    task automatic upset_variant_register(int which);
      int copy_sel = $urandom_range(0, 2);
      int bit_sel = $urandom_range(0, variant_register_width(which) - 1);
      bd_request('{op: BD_BENCH, index: BENCH_VARIANT_FLIP, which: which, addr: copy_sel, bit_sel: bit_sel, default: 0});
    endtask

    // SEQUENCING HELPERS
    // First free slot a few cycles ahead, keeping the phase
    function automatic longint next_slot();
      longint c = armed_strobe;
      while (c < cycle + 4) c += cfg_ii;
      return c;
    endfunction

    // Every accepted frame decided and every queued packet read
    task automatic drain();
      longint limit = cycle + missing_after + 2 * cfg_ii + 200 * PACKET_WORDS;
      while (!tsb.idle() && cycle < limit) @(negedge clk);
      repeat (RAW_SLACK + 4) @(negedge clk);
      sb.check(tsb.idle(), $sformatf("%0d frames undecided, %0d packets unread after draining", sb.pending.size(),
                                     rp_model_raw_queued()));
    endtask

    // REGISTER ACCESS OVER I2C
    function automatic int saturate16(int value);
      return value > 16'hFFFF ? 16'hFFFF : value;
    endfunction

    task automatic check_counters(string what);
      host_fetch(ADDR_CNT_TRIGGERS, 10, what);
      sb.check(read_word(0) == saturate16(tsb.triggers), $sformatf("%s: CNT_TRIGGERS %0d, expected %0d", what,
                                                                   read_word(0), tsb.triggers));
      sb.check(read_word(2) == saturate16(tsb.passed_frames), $sformatf("%s: CNT_PASSED %0d, expected %0d", what,
                                                                        read_word(2), tsb.passed_frames));
      sb.check(read_word(4) == saturate16(tsb.overflows), $sformatf("%s: CNT_OVERFLOW %0d, expected %0d", what,
                                                                    read_word(4), tsb.overflows));
      sb.check(read_word(6) == saturate16(tsb.packets_corrected),
               $sformatf("%s: CNT_RAW_CORRECTED %0d, expected %0d", what, read_word(6), tsb.packets_corrected));
      sb.check(read_word(8) == saturate16(tsb.packets_uncorrected),
               $sformatf("%s: CNT_RAW_UNCORRECTED %0d, expected %0d", what, read_word(8), tsb.packets_uncorrected));
    endtask

    task automatic check_raw_status(int occupancy, bit busy, string what);
      byte unsigned expected = byte'(occupancy) | (busy << RAW_STATUS_BUSY);
      host_fetch(ADDR_RAW_STATUS, 1, what);
      sb.check(u_i2c.data_buf[0] == expected, $sformatf("%s: RAW_STATUS %h, expected %h", what, u_i2c.data_buf[0],
                                                        expected));
    endtask

    // SCORER CONFIGURATION
    function automatic int unsigned scorer_draw();
      scorer_state ^= scorer_state << 13;
      scorer_state ^= scorer_state >> 17;
      scorer_state ^= scorer_state << 5;
      return scorer_state;
    endfunction

    // Means near the latents of a sample frame, shift and threshold set for about PASS_PERCENT passing
    task automatic set_scorer(int prescale_value, int pass_percent, bit is_signed);
      int means[LATENTS];
      int weights[LATENTS];
      int cells[CELLS];
      int latents[LATENTS];
      longint sums[$];
      int shift = 0;
      int threshold;
      byte unsigned bytes[$];

      // Sample frames from their own generator, so that the driver's sequence is unchanged
      for (int n = 0; n < LATENTS; n++) weights[n] = 1 + int'(scorer_draw() % 255);
      foreach (cells[j]) cells[j] = int'(scorer_draw() % (1 << CELL_W));
      rp_model_frame(cells, latents);
      foreach (means[n]) means[n] = (latents[n] + int'(scorer_draw() % 17) - 8) & 8'hFF;
      tsb.configure(means, weights, 0, 0, prescale_value, is_signed);
      for (int s = 0; s < CALIBRATION_FRAMES; s++) begin
        foreach (cells[j]) cells[j] = int'(scorer_draw() % (1 << CELL_W));
        rp_model_frame(cells, latents);
        sums.push_back(rp_model_score_sum(latents));
      end
      sums.sort();
      while ((sums[CALIBRATION_FRAMES*3/4] >> shift) > 200) shift++;
      threshold = int'(sums[CALIBRATION_FRAMES*(100-pass_percent)/100] >> shift);
      if (threshold > 254) threshold = 254;
      if (pass_percent >= 100) threshold = 0;
      tsb.configure(means, weights, shift, threshold, prescale_value, is_signed);
      $display("scorer: shift %0d, threshold %0d, prescale %0d, latents signed %0d", shift, threshold, prescale_value,
               is_signed);

      foreach (means[n]) bytes.push_back(byte'(means[n]));
      foreach (weights[n]) bytes.push_back(byte'(weights[n]));
      bytes.push_back(byte'(shift));
      bytes.push_back(byte'(threshold));
      bytes.push_back(byte'(prescale_value));
      host_write(ADDR_SCORE_MEAN_FIRST, bytes, "scorer configuration");
      host_fetch(ADDR_SCORE_MEAN_FIRST, SCORER_BYTES, "scorer configuration");
      for (int i = 0; i < SCORER_BYTES; i++)
        sb.check(u_i2c.data_buf[i] == bytes[i], $sformatf("scorer register %h reads %h, written %h",
                                                          ADDR_SCORE_MEAN_FIRST + i, u_i2c.data_buf[i], bytes[i]));
    endtask

    task automatic bring_up(int prescale_value, int pass_percent);
      apply_reset(4);
      wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT");
      load_configuration();
      set_scorer(prescale_value, pass_percent, ctrl_signed[CTRL_LATENT_SIGNED]);
      arm();
    endtask

    // Counters and an empty pipe after the traffic
    task automatic final_checks();
      drain();
      check_counters("end of test");
      check_raw_status(0, 0, "end of test");
      host_fetch(ADDR_VARIANT, 1, "VARIANT");
      sb.check(u_i2c.data_buf[0] == 8'd1, $sformatf("VARIANT reads %0d, expected 1", u_i2c.data_buf[0]));
    endtask

    // TESTS
    task automatic test_random();
      bring_up(0, 50);
      u_fe.run(300);
      final_checks();
    endtask

    // One upset every 500 cycles in a single copy of a triplicated register of the core, the
    // array or the variant, a tile sync copy or one SRAM bit of a tile; every decision and
    // packet must stay as the model gives it.
    task automatic test_upsets();
      longint sram_hit[string];
      longint stop;
      int frames = UPSET_CYCLES / cfg_ii;
      bring_up(1, 60);
      stop = cycle + UPSET_CYCLES;
      fork
        u_fe.run(frames);
        begin
          while (cycle + UPSET_SPACING < stop) begin
            repeat (UPSET_SPACING - 1) @(negedge clk);
            if ($urandom_range(0, 4) == 0) begin
              @(negedge clk);
              #1;
              upset_variant_register($urandom_range(0, 10));
              upset_count["scorer and raw pipe"]++;
            end else begin
              inject_upset(sram_hit);
            end
          end
        end
      join
      final_checks();
      sb.check(alarm === 1'b0, "alarm raised by single upsets");
      sb.check(bd_counter(CNT_CONTROL_UPSETS) > 0, "no control upset counted");
      sb.check(bd_counter(CNT_ECC_UNCORRECTED) == 0, "uncorrectable word counted");
      foreach (upset_count[name]) $display("upsets: %0d in %s", upset_count[name], name);
    endtask

    // Readout slower than the triggers, so the derandomizer fills and overflows at random
    task automatic test_random_slow();
      bring_up(1, 60);
      u_fe.run(300);
      sb.check(tsb.overflows > 0, "no overflow with the slow readout");
      final_checks();
    endtask

    // Derandomizer full with the readout held off
    task automatic test_derand_full();
      int frames = 2 * DERAND_DEPTH;

      u_ro.hold = 1;
      bring_up(0, 100);
      u_fe.run(frames);
      repeat (missing_after) @(negedge clk);
      sb.check(tsb.triggers > DERAND_DEPTH + 1, $sformatf("only %0d triggers", tsb.triggers));
      sb.check(tsb.overflows == tsb.triggers - DERAND_DEPTH - 1, $sformatf("%0d overflows with %0d triggers",
                                                                             tsb.overflows, tsb.triggers));
      check_raw_status(DERAND_DEPTH, 1, "readout held off");
      check_counters("readout held off");

      u_ro.hold = 0;
      u_fe.start_at(next_slot());
      u_fe.run(20);
      final_checks();
    endtask

    // Store faults planted while frames wait, readout held off
    task automatic plant_raw(int bits, int outcome);
      int words;

      u_ro.hold = 1;
      u_fe.start_at(next_slot());
      u_fe.run(6);
      repeat (missing_after) @(negedge clk);
      sb.check(tsb.queued_tags.size() > 0, "no frame queued for the store fault");
      foreach (tsb.queued_tags[i]) tsb.ecc_expect[int'(tsb.queued_tags[i])] = outcome;
      bd_raw_flip(bits, words);
      $display("cycle %0d: %0d bit(s) flipped in %0d store words, %0d packets waiting", cycle, bits, words,
               tsb.queued_tags.size());
      u_ro.hold = 0;
      while (tsb.queued_tags.size() > 0 && cycle < max_cycles) @(negedge clk);
    endtask

    task automatic test_raw_ecc();
      int corrected;

      bring_up(0, 100);
      u_fe.run(4);
      plant_raw(1, ECC_SINGLE_MAYBE);
      corrected = tsb.packets_corrected;
      sb.check(corrected > 0, "no packet with a corrected store error");
      sb.check(tsb.packets_uncorrected == 0, "uncorrectable store error after single errors");
      plant_raw(2, ECC_DOUBLE_MAYBE);
      sb.check(tsb.packets_uncorrected > 0, "no packet with an uncorrectable store error");
      u_fe.start_at(next_slot());
      u_fe.run(10);
      final_checks();
    endtask

    // Missing strobes, a tag jump and an in-frame strobe, then relock
    task automatic test_flags();
      bring_up(2, 60);
      u_fe.run(20);
      repeat (2) u_fe.missing();
      u_fe.run(10);
      u_fe.jump_tag(3);
      u_fe.run(10);
      u_fe.inframe(2);
      wait_state(SEQ_ARMED, missing_after + 4 * cfg_ii, "relock after in-frame strobe");
      repeat (missing_after) @(negedge clk);
      sb.check(sb.pending.size() == 0, $sformatf("%0d frames undecided in ARMED", sb.pending.size()));
      sb.arm();
      armed_strobe = cycle + 3;
      u_fe.start_at(armed_strobe);
      u_fe.run(20);
      final_checks();
      sb.check(tsb.flag_count[FLAG_TAG_GAP] > 0, "no trigger output with the tag-gap flag");
      sb.check(tsb.flag_count[FLAG_INVALID] > 0, "no trigger output with the invalid flag");
    endtask

    // Prescale 3 with about half the frames passing
    task automatic test_prescale();
      bit fail_at_zero = 0;
      bit fail_between = 0;

      bring_up(3, 50);
      u_fe.run(90);
      final_checks();

      // The count advances past a failing frame, whether it fails at zero or between
      for (int i = 0; i + 3 < tsb.phase_seen.size(); i++) begin
        if (tsb.phase_seen[i] == 0 && tsb.pass_seen[i] == 0 && tsb.pass_seen[i+1] == 1 && tsb.kept_seen[i+1] == 0)
          fail_at_zero = 1;
        if (tsb.phase_seen[i] == 1 && tsb.pass_seen[i] == 0 && tsb.phase_seen[i+2] == 0 && tsb.pass_seen[i+2] == 1 &&
            tsb.kept_seen[i+2] == 1 && i > 0 && tsb.kept_seen[i-1] == 1)
          fail_between = 1;
      end
      sb.check(fail_at_zero, "no frame failing at prescale count 0 followed by a passing frame");
      sb.check(fail_between, "no failing frame between two kept frames");
    endtask

    // Queued frames leave through CONFIG after RUN is cleared with the derandomizer full
    task automatic test_reconfig();
      longint avoid[$];
      longint stop;
      int invalid;
      int frames = DERAND_DEPTH + 8;

      u_ro.hold = 1;
      bring_up(0, 100);
      u_fe.run(frames);

      avoid.push_back(slot(0) + 1);
      stop = safe_cycle(slot(frames - 1) + FE_WORDS + 1, avoid);
      wait_until(stop);
      bd_write_ctrl(ctrl_signed);
      invalid = sb.invalidate_in_flight(cycle);
      $display("cycle %0d: RUN cleared, %0d frames in flight", cycle, invalid);
      sb.check(invalid > 0, "no frame in flight when RUN was cleared");
      wait_state(SEQ_CONFIG, missing_after + 3 * cfg_ii, "stop after RUN cleared");
      repeat (missing_after) @(negedge clk);
      sb.check(sb.pending.size() == 0, $sformatf("%0d frames undecided in CONFIG", sb.pending.size()));
      sb.check(tsb.overflows > 0, "derandomizer did not overflow before the stop");
      check_raw_status(DERAND_DEPTH, 1, "CONFIG with the derandomizer full");

      u_ro.hold = 0;
      while (rp_model_raw_queued() > 0 && bd_state() == SEQ_CONFIG && cycle < stop + 100000) @(negedge clk);
      sb.check(bd_state() == SEQ_CONFIG, "state left CONFIG during the readout");
      sb.check(rp_model_raw_queued() == 0, $sformatf("%0d packets not read in CONFIG", rp_model_raw_queued()));
      drain();
      check_raw_status(0, 0, "CONFIG after the readout");

      arm();
      u_fe.run(30);
      final_checks();
    endtask

    // Soft reset in CONFIG with a packet half read and more queued behind it
    task automatic test_soft_reset();
      longint avoid[$];
      longint stop;
      int limit = 0;

      u_ro.hold = 1;
      bring_up(3, 100);
      u_fe.run(20);
      avoid.push_back(slot(0) + 1);
      stop = safe_cycle(slot(19) + FE_WORDS + 1, avoid);
      wait_until(stop);
      bd_write_ctrl(ctrl_signed);
      void'(sb.invalidate_in_flight(cycle));
      wait_state(SEQ_CONFIG, missing_after + 3 * cfg_ii, "stop after RUN cleared");
      repeat (missing_after) @(negedge clk);
      sb.check(tsb.queued_tags.size() > 2, $sformatf("only %0d packets queued", tsb.queued_tags.size()));

      u_ro.hold = 0;
      while (!(u_ro.count > 4 && u_ro.count < 30) && limit < 2000) begin
        @(negedge clk);
        limit++;
      end
      u_ro.hold = 1;
      $display("cycle %0d: soft reset with %0d words of a packet read and %0d packets queued", cycle, u_ro.count,
               tsb.queued_tags.size());
      sb.check(rp_model_trig_phase() != 0, "prescale count already 0 at the soft reset");
      u_ro.cut_allowed = 1;
      host_write(ADDR_CMD, '{byte'(1 << CMD_SOFT_RESET)}, "soft reset");
      repeat (8) @(negedge clk);
      u_ro.cut_allowed = 0;
      tsb.soft_reset();
      u_ro.flush();
      sb.check(ro_valid === 1'b0, "readout word still offered after the soft reset");
      check_raw_status(0, 0, "after soft reset");

      // A cut packet is not resumed
      u_ro.hold = 0;
      repeat (4 * PACKET_WORDS) @(negedge clk);
      wait_state(SEQ_CONFIG, 200, "CONFIG after soft reset");
      arm();
      u_fe.run(24);
      final_checks();
    endtask

    // Soft reset in RUN with frames in flight and a packet on the readout, then a strobe in S
    task automatic test_soft_reset_run();
      longint started;
      longint first;
      longint aim = -1;
      longint acted;
      int duration;
      int frames;
      int output_offset;
      int target;
      int lost;
      int value;

      u_ro.hold = 1;
      bring_up(2, 100);
      u_i2c.fast_bus();
      u_i2c.negedge_drive = 1;
      u_fe.run(8);

      // Command timing from a write of the same prescale
      @(negedge clk);
      started = cycle;
      command_cycle = -1;
      host_write_byte(ADDR_PRESCALE, 8'd2, "PRESCALE");
      duration = int'(command_cycle - started);
      sb.check(command_cycle > started && tsb.latency >= 0, $sformatf("command timing %0d, trigger latency %0d",
                                                                      duration, tsb.latency));

      // S after the last strobe, with the decisions before it taken and none due in the next cycles.
      // The scoreboard is flushed a few cycles ahead of S, so the last output must be decided by then.
      u_ro.hold = 0;
      frames = duration / cfg_ii + 4;
      first = next_slot();
      u_fe.start_at(first);
      output_offset = FE_WORDS - 1 + tsb.latency;
      target = (2 * RAW_SLACK + 4 + cfg_ii - 3) / 2;
      for (longint c = first + longint'(frames - 1) * cfg_ii + FE_WORDS + 8; aim < 0; c++)
        if (((c - armed_strobe - output_offset) % cfg_ii + cfg_ii) % cfg_ii == target) aim = c;

      fork
        u_fe.run(frames);
        begin
          wait_until(aim - duration);
          command(CMD_SOFT_RESET, acted);
        end
      join
      u_ro.cut_allowed = 1;
      sb.check(acted >= aim - 4 && acted <= aim + 4, $sformatf("soft reset at cycle %0d, aimed at %0d", acted, aim));
      sb.check(cycle + 2 < acted, $sformatf("soft reset at cycle %0d found at %0d", acted, cycle));
      sb.check(bd_state() == SEQ_RUN, $sformatf("state %0d before the soft reset, expected RUN", bd_state()));
      lost = sb.pending.size();
      sb.check(lost > 0, "no frame in flight at the soft reset");
      sb.check(rp_model_raw_queued() > 0, "no packet queued at the soft reset");
      $display("cycle %0d: soft reset in RUN with %0d frames in flight, %0d packets queued, prescale count %0d", acted,
               lost, rp_model_raw_queued(), rp_model_trig_phase());

      // ARMED after S, so the strobe in S is period 0 and carries no tag gap
      sb.flush();
      sb.arm();
      armed_strobe = acted;
      u_fe.start_at(acted);
      u_fe.jump_tag(7);
      fork
        u_fe.run(30);
        begin
          wait_until(acted);
          sb.check(ro_valid === 1'b1 || u_ro.count > 0, "no packet on the readout at the soft reset");
          $display("cycle %0d: %0d words of a packet read, word on offer %b", cycle, u_ro.count, ro_valid);
          repeat (2) begin
            @(negedge clk);
            sb.check(ro_valid === 1'b0, $sformatf("readout word offered at cycle %0d after the soft reset", cycle));
          end
          u_ro.cut_allowed = 0;
          tsb.soft_reset();
          u_ro.flush();
        end
      join
      final_checks();

      // The stop sent to the tiles in S is not a lockstep error
      host_read_counter(ADDR_CNT_LOCKSTEP_ERRORS, value);
      sb.check(value == 0, $sformatf("LOCKSTEP_ERRORS %0d after the soft reset, expected 0", value));
    endtask

    // Reset with a packet half read, then strobes and an I2C access from the first running edge
    task automatic test_reset_traffic();
      longint released;
      int limit;

      bring_up(1, 70);
      u_fe.run(40);
      limit = 0;
      while (!(u_ro.count > 4 && u_ro.count < 30) && limit < 20000) begin
        @(negedge clk);
        limit++;
      end
      sb.check(u_ro.count > 4, "no packet in progress for the reset");
      $display("cycle %0d: reset with %0d words of a packet read, %0d frames undecided", cycle, u_ro.count,
               sb.pending.size());

      rst_n = 0;
      repeat (2) @(negedge clk);
      u_trig.quiet = 1;
      u_ro.quiet = 1;
      sb.flush();
      tsb.flush();
      u_ro.flush();
      repeat (2) @(negedge clk);
      rst_n = 1;
      released = cycle;

      // The block runs from the second edge after release
      fork
        u_fe.stray_strobes(released + 2, 3);
        begin
          wait_until(released + 2);
          host_fetch(ADDR_VARIANT, 1, "first access after reset");
          sb.check(u_i2c.data_buf[0] == 8'd1, $sformatf("VARIANT reads %0d after reset", u_i2c.data_buf[0]));
        end
      join
      wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT after reset");
      sb.check(bd_counter(CNT_DROPPED) == 3, $sformatf("DROPPED %0d after reset, expected 3", bd_counter(CNT_DROPPED)));
      host_fetch(ADDR_SCORE_SHIFT, 4, "scorer after reset");
      for (int i = 0; i < 4; i++)
        sb.check(u_i2c.data_buf[i] == 0, $sformatf("register %h reads %h after reset", ADDR_SCORE_SHIFT + i,
                                                   u_i2c.data_buf[i]));
      check_counters("after reset");
      sb.check(u_trig.quiet_violations == 0 && u_ro.quiet_violations == 0, "outputs after reset");
      u_trig.quiet = 0;
      u_ro.quiet = 0;

      load_configuration();
      set_scorer(1, 70, ctrl_signed[CTRL_LATENT_SIGNED]);
      arm();
      u_fe.run(30);
      final_checks();
    endtask

    // Self-test at full rate: the golden frame displaces one front-end frame, is decided with the
    // self-test flag and trigger bit 0, and is neither stored nor read out
    task automatic test_selftest();
      int cells[CELLS];
      logic [15:0] signature;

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
      set_scorer(2, 70, ctrl_signed[CTRL_LATENT_SIGNED]);
      arm();

      // Command timing is taken at the pins, which needs the slow bus driven at falling edges
      u_i2c.fast_bus();
      u_i2c.negedge_drive = 1;
      run_selftest_pair(cells, signature);
      final_checks();
      check_selftest_pair_counters();
    endtask

    // Derandomizer full at II 16 with the readout held off, then read out at random
    task automatic test_derand_full_ii16();
      sb.check(cfg_ii == 16, $sformatf("II %0d in the configuration, expected 16", cfg_ii));
      u_ro.hold = 1;
      bring_up(0, 100);
      u_fe.run(3 * DERAND_DEPTH);
      repeat (missing_after) @(negedge clk);
      sb.check(tsb.overflows == tsb.triggers - DERAND_DEPTH - 1, $sformatf("%0d overflows with %0d triggers",
                                                                             tsb.overflows, tsb.triggers));
      check_raw_status(DERAND_DEPTH, 1, "readout held off");
      check_counters("readout held off");

      // Back-to-back frames while the readout drains at random
      u_ro.hold = 0;
      u_fe.start_at(next_slot());
      u_fe.run(200);
      final_checks();
    endtask

    // PROGRAM BANKS
    function automatic void bank_case_selected();
      missing_after = LATENCY_LIMIT + RAW_SLACK + 16;
      if (tsb.schedule_latency() > LATENCY_LIMIT) missing_after = tsb.schedule_latency() + RAW_SLACK + 16;
    endfunction

    // Frames of the selected case on the active bank, started and stopped over I2C
    task automatic run_bank(string label);
      int outputs = tsb.outputs_seen;
      host_arm();
      u_fe.run(BANK_FRAMES);
      drain();
      sb.check(tsb.outputs_seen - outputs == BANK_FRAMES, $sformatf("%s: %0d trigger outputs for %0d frames", label,
                                                                    tsb.outputs_seen - outputs, BANK_FRAMES));
      host_stop({"stop after ", label});
      $display("cycle %0d: %s: %0d frames on bank %0d, decisions and scores as the model gives them", cycle, label,
               BANK_FRAMES, active_bank);
    endtask

    // Network A in bank 0 and network B in bank 1, run A, B and A again without loading the
    // memories again; the settings and the scorer of each are written over I2C with the bank
    task automatic test_bank_select();
      localparam int HOST_TILE = 5;

      u_i2c.fast_bus();
      apply_reset(4);
      wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT");
      sb.check(nonzero_words() == 0, $sformatf("%0d tile words not zero after INIT", nonzero_words()));
      check_bank_reads(0, "after reset");

      select_case(net_b_path, cfg_b_path);
      settle_after_init();
      load_tiles(1);
      host_bank1_words(HOST_TILE);
      sb.check(tiles_differ(1) == 0, $sformatf("%0d words of bank 1 differ from %s", tiles_differ(1), cfg_b_path));

      select_case(net_path, cfg_path);
      load_configuration(0);
      set_scorer(0, 60, ctrl_signed[CTRL_LATENT_SIGNED]);
      check_bank_reads(0, "bank 0 loaded");
      run_bank("network A on bank 0");

      select_case(net_b_path, cfg_b_path);
      host_write_settings(1);
      set_scorer(0, 60, ctrl_signed[CTRL_LATENT_SIGNED]);
      check_bank_reads(1, "BANK 1 written");
      run_bank("network B on bank 1");
      sb.check(tiles_differ(1) == 0, $sformatf("%0d words of bank 1 changed by the run", tiles_differ(1)));

      select_case(net_path, cfg_path);
      host_write_settings(0);
      set_scorer(0, 60, ctrl_signed[CTRL_LATENT_SIGNED]);
      check_bank_reads(0, "BANK 0 written again");
      sb.check(tiles_differ(0) == 0, $sformatf("%0d words of bank 0 changed while bank 1 ran", tiles_differ(0)));
      run_bank("network A on bank 0 again");

      final_checks();
      sb.check(bd_counter(CNT_LOCKSTEP_ERRORS) == 0 && bd_counter(CNT_ECC_CORRECTED) == 0 &&
               bd_counter(CNT_ECC_UNCORRECTED) == 0 && bd_counter(CNT_DROPPED) == 0,
               $sformatf("LOCKSTEP_ERRORS %0d, ECC_CORRECTED %0d, ECC_UNCORRECTED %0d, DROPPED %0d, expected 0",
                         bd_counter(CNT_LOCKSTEP_ERRORS), bd_counter(CNT_ECC_CORRECTED), bd_counter(CNT_ECC_UNCORRECTED),
                         bd_counter(CNT_DROPPED)));
      sb.check(tsb.flag_count[FLAG_ECC] == 0 && alarm === 1'b0, $sformatf("%0d decisions with the ECC flag, alarm %b",
                                                                         tsb.flag_count[FLAG_ECC], alarm));
    endtask

    `include "rp_trig_campaign.svh"

    `include "rp_control_tests_trigger.svh"

    `include "rp_trig_swap_helpers.svh"

    `include "rp_swap_trigger_tests.svh"

    `include "rp_swap_campaign.svh"

    `include "rp_swap_campaign_trigger.svh"


    // RUN
    task automatic run();
      string net;
      string cfg;
      int last;
      int flip;

      if (!$value$plusargs("net=%s", net)) net = "dv/tests/cases/dense64.net";
      if (!$value$plusargs("cfg=%s", cfg)) cfg = "dv/tests/cases/dense64.cfg";
      if (!$value$plusargs("flip_signed=%d", flip)) flip = 0;
      if (rp_model_self_check() != 0) $fatal(1, "FAIL: model self-check");
      if (rp_model_load(net) != 0) $fatal(1, "FAIL: model cannot load %s", net);
      last = rp_model_layers() - 1;
      ctrl_signed = rp_model_relu(last, 0) ? 8'h00 : 8'h02;
      if (flip != 0) ctrl_signed ^= 8'h02;
      net_path = net;
      cfg_path = cfg;
      bank_cases();
      read_cfg(cfg);
      sb.configure(cfg_ii, cfg_egress_periods, cfg_egress_step);
      if (tsb.schedule_latency() > LATENCY_LIMIT) missing_after = tsb.schedule_latency() + RAW_SLACK + 16;
      u_fe.setup(seed, cfg_ii);
      u_ro.setup(seed, ready_percent);
      $display("%s: seed %0d, II %0d, egress period %0d step %0d, ready %0d%%, net %s", test_name, seed, cfg_ii,
               cfg_egress_periods, cfg_egress_step, ready_percent, net);

      case (test_name)
        "random": test_random();
        "random_slow": test_random_slow();
        "derand_full": test_derand_full();
        "prescale": test_prescale();
        "reconfig": test_reconfig();
        "raw_ecc": test_raw_ecc();
        "reset_traffic": test_reset_traffic();
        "soft_reset": test_soft_reset();
        "soft_reset_run": test_soft_reset_run();
        "flags": test_flags();
        "upsets": test_upsets();
        "selftest": test_selftest();
        "derand_full_ii16": test_derand_full_ii16();
        "upset_full": test_upset_full();
        "bank_select": test_bank_select();
        "swap_scorer": test_swap_scorer();
        "swap_upset_full": test_swap_upset_full();
        "reset_sync_upset", "selftest_golden_ecc", "selftest_golden_double": run_control_test(test_name);
        default: $fatal(1, "FAIL: unknown test %s", test_name);
      endcase
    endtask
  endclass

  rp_tests tests;

  initial begin
    sb = new();
    tsb = new();
    tests = new();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 300000;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 60;
    void'($urandom(seed));
    scorer_state = seed ^ 32'h3c3c_a5a5;
    tests.run();
    finish_test();
  end

  // COVER POINTS
  logic [2:0] seq_state;
  logic soft_reset;

  assign seq_state = bd_state();
  assign soft_reset = bd_soft_reset();

  cp_trigger_pass: cover property (@(posedge clk) trig_valid && trig_bit);
  cp_trigger_fail: cover property (@(posedge clk) trig_valid && !trig_bit);
  cp_overflow_flag: cover property (@(posedge clk) trig_valid && trig_flags[FLAG_OVERFLOW]);
  cp_overflow_ii16: cover property (@(posedge clk) trig_valid && trig_flags[FLAG_OVERFLOW] && cfg_ii == 16);
  cp_selftest_decision: cover property (@(posedge clk) trig_valid && trig_flags[FLAG_SELFTEST]);
  cp_tag_gap_decision: cover property (@(posedge clk) trig_valid && trig_flags[FLAG_TAG_GAP]);
  cp_invalid_decision: cover property (@(posedge clk) trig_valid && trig_flags[FLAG_INVALID]);
  cp_readout_stall: cover property (@(posedge clk) ro_valid && !ro_ready);
  cp_packet_end: cover property (@(posedge clk) ro_valid && ro_ready && ro_last);
  cp_packet_cut: cover property (@(posedge clk) !ro_valid && $past(ro_valid && !ro_last));
  cp_reset_in_packet: cover property (@(posedge clk) !rst_n && $past(rst_n && ro_valid && !ro_first));
  cp_strobe_after_reset: cover property (@(posedge clk) fe_strobe && rst_n && (!$past(rst_n, 2) || !$past(rst_n, 3)));
  cp_soft_reset_in_run: cover property (@(posedge clk) soft_reset && $past(seq_state) == SEQ_RUN);
  cp_state_stopping: cover property (@(posedge clk) seq_state == SEQ_STOPPING);

  // WATCHDOG
  initial begin
    wait (max_cycles > 0);
    wait (cycle >= max_cycles);
    sb.check(0, $sformatf("watchdog: %0d cycles", max_cycles));
    finish_test();
  end

endmodule
