    // REQUESTS THAT MEET A SWAP
    // The SWAP request goes over I2C. A pending swap lasts less than a period and a swap in
    // progress a few periods, far less than one I2C write, so the soft reset and the self-test
    // command that meet it are given as strobes of the register file, and the configure request
    // by a backdoor write of RUN.
    int meet_cells[CELLS];
    logic [15:0] meet_signature[2];
    int meet_selftests;

    function automatic int meet_period();
      return int'((cycle - armed_strobe) / longint'(cfg_ii));
    endfunction

    // Cycle 0 to the flag read of a frame of either bank
    function automatic int meet_read_offset(rp_frame f);
      return f.latency - (LEAVE_LAT + 1 + UPLINK_WORDS - 1 - (FE_WORDS - 1));
    endfunction

    // RUN set with the CTRL of case BANK_CASE, traffic three cycles after ARMED
    task automatic meet_arm(int bank_case);
      @(negedge clk);
      bd_write_ctrl(case_ctrl(bank_case, 1), bank_case_bank[bank_case]);
      wait_state(SEQ_ARMED, 16, "arm");
      sb.arm();
      armed_strobe = cycle + 3;
      u_fe.start_at(armed_strobe);
    endtask

    task automatic meet_traffic();
      swap_traffic_stop = 0;
      fork
        while (!swap_traffic_stop) u_fe.run(1);
      join_none
    endtask

    // Golden frame over I2C, and each bank's SIGNATURE at the signature of its own network
    task automatic meet_golden_setup();
      int latents[LATENTS];
      load_golden(meet_cells);
      for (int b = 0; b < 2; b++) begin
        reload_model_frame(b, meet_cells, latents);
        meet_signature[b] = 16'(rp_model_signature(latents));
        host_write_byte(ADDR_HOST_BANK, 8'(b), "HOST_BANK");
        write_signature(meet_signature[b]);
      end
      sb.check(meet_signature[0] != meet_signature[1],
               $sformatf("golden frame gives signature %h in both networks, so the banks cannot be told apart",
                         meet_signature[0]));
      $display("golden frame signature %h on bank 0, %h on bank 1", meet_signature[0], meet_signature[1]);
    endtask

    // Start case in bank 0 and shadow case in bank 1, both in CONFIG, the shadow's settings over
    // I2C; returns in RUN with traffic once the shadow bank is clean
    task automatic meet_bring_up(bit golden);
      bit clean;
      swap_cases(0);
      u_i2c.fast_bus();
      u_i2c.negedge_drive = 1;
      swap_active = 0;
      swaps_taken = 0;
      swap_boundary = -1;
      meet_selftests = 0;
      apply_reset(4);
      wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT");
      bd_load_start(CASE_START);
      swap_model(CASE_START, CASE_SHADOW);
      bd_load_bank_case(CASE_SHADOW);
      if (golden) meet_golden_setup();
      host_write_bank_settings(CASE_SHADOW, 0);
      meet_arm(CASE_START);
      meet_traffic();
      wait_until(slot(4));
      wait_shadow_clean("shadow case in bank 1", clean);
      if (!clean) finish_test();
    endtask

    // SWAP over I2C with S in the middle of the period before a slot, returned with that slot;
    // BOOK books the swap in the scoreboard
    task automatic meet_swap(bit book, string label, output longint acted, output longint boundary);
      int duration;
      int period;
      logic [7:0] expected;

      one_byte_duration(duration);
      period = meet_period() + 3 + duration / cfg_ii;
      wait_until(slot(period) - longint'(cfg_ii / 2 + duration));
      if (book) swap_issue(1, label, acted, expected);
      else begin
        swap_write(8'(1 << SWAP_REQUEST), acted);
        expected = swap_reasons(acted, bd_state() == SEQ_RUN, 1);
      end
      boundary = slot_from(acted);
      sb.check(expected == 0, $sformatf("%s: swap request in S %0d expected refused %b", label, acted, expected));
      sb.check(boundary == slot(period) && acted < boundary - 4,
               $sformatf("%s: swap request in S %0d, boundary slot %0d, aimed at the period before slot %0d", label,
                         acted, boundary, slot(period)));
      $display("cycle %0d: %s: SWAP acts in S %0d, boundary slot %0d", cycle, label, acted, boundary);
    endtask

    // Soft reset in cycle AT, by strobe or, with I2C set, by a CMD write whose S is returned in AT.
    // Frames accepted before AT are lost, and the first strobe at the pins in AT or later is
    // period 0 of the next run. The core's pulse must keep the offset that a CMD write gave.
    int meet_pulse_offset = -100;

    task automatic meet_soft_reset(inout longint at, input string label, input bit i2c = 0);
      int pulses = soft_resets;
      if (i2c) command(CMD_SOFT_RESET, at);
      sb.check(at > cycle + 1, $sformatf("%s: soft reset aimed at %0d, reached at %0d", label, at, cycle));
      wait_until(at - 1);
      u_up.expect_cut = 1;
      wait_until(at);
      if (!i2c) bd_strobe(STROBE_SOFT_RESET);
      @(negedge clk);
      for (int i = sb.pending.size() - 1; i >= 0; i--) if (sb.pending[i].strobe < at) sb.pending.delete(i);
      sb.arm();
      u_up.flush();
      u_up.expect_cut = 0;
      armed_strobe = slot_from(at);
      sb.check(bd_state() == SEQ_ARMED, $sformatf("%s: state %0d after the soft reset, expected ARMED", label, bd_state()));
      @(negedge clk);
      sb.check(soft_resets == pulses + 1 && soft_reset_at >= at - 1 && soft_reset_at <= at + 1,
               $sformatf("%s: soft reset pulse of the core at cycle %0d, S is %0d", label, soft_reset_at, at));
      if (i2c) meet_pulse_offset = int'(soft_reset_at - at);
      else if (meet_pulse_offset > -100)
        sb.check(soft_reset_at - at == meet_pulse_offset,
                 $sformatf("%s: core pulse %0d cycles after the strobe, %0d after S of a CMD write", label,
                           soft_reset_at - at, meet_pulse_offset));
      $display("cycle %0d: %s: soft reset in S %0d by %s, core pulse at %0d, next run from slot %0d", cycle, label, at,
               i2c ? "CMD" : "strobe", soft_reset_at, armed_strobe);
    endtask

    // Configure request in cycle AT by backdoor: every frame in flight, of either bank, leaves invalid
    function automatic int meet_invalidate(longint at);
      int count = 0;
      foreach (sb.pending[i])
        if (sb.pending[i].strobe + 1 <= at && at <= sb.pending[i].strobe + meet_read_offset(sb.pending[i])) begin
          sb.set_invalid(sb.pending[i]);
          count++;
        end
      return count;
    endfunction

    task automatic meet_check_swap(bit cancelled, string label);
      byte unsigned status;
      byte unsigned refused;
      byte unsigned count;
      read_swap(status, refused, count);
      sb.check(!status[SWAP_STATUS_PENDING] && !status[SWAP_STATUS_IN_PROGRESS] && status[SWAP_STATUS_BANK] == swap_active[0] &&
               status[SWAP_STATUS_CANCELLED] == cancelled && status[SWAP_STATUS_TAKEN] == !cancelled,
               $sformatf("%s: SWAP_STATUS %b, expected bank %0d and the request %s", label, status, swap_active,
                         cancelled ? "cancelled" : "taken to its boundary"));
      sb.check(refused == 0 && count == 8'(swaps_taken),
               $sformatf("%s: SWAP_REFUSED %b, SWAP_COUNT %0d, expected 0 and %0d", label, refused, count, swaps_taken));
      check_bank_reads(swap_active, label);
    endtask

    // Traffic stopped and drained. MISSING is read before the first empty slot, and it counts
    // from the last soft reset or hard reset.
    task automatic meet_finish(bit ecc, int missing = 0);
      swap_traffic_stop = 1;
      wait (u_fe.requested == 0);
      check_counter(CNT_MISSING, missing, "MISSING");
      check_counter(CNT_DROPPED, 0, "DROPPED");
      check_counter(CNT_TAG_ERRORS, 0, "TAG_ERRORS");
      drain();
      check_counter(CNT_LOCKSTEP_ERRORS, 0, "LOCKSTEP_ERRORS");
      if (!ecc) begin
        check_counter(CNT_ECC_UNCORRECTED, 0, "ECC_UNCORRECTED");
        sb.check(sb.ecc_flagged == 0 && alarm === 1'b0, $sformatf("%0d frames with the ECC flag, alarm %b", sb.ecc_flagged,
                                                                 alarm));
      end
    endtask

    // PENDING SWAP MET BY A SOFT RESET
    task automatic test_swap_meet_reset_pending();
      longint acted;
      longint boundary;
      longint at;
      byte unsigned status;

      meet_bring_up(0);
      meet_soft_reset(at, "soft reset over I2C", 1);
      wait (!i2c_request);
      wait_frames(10);
      meet_swap(0, "swap met by a soft reset", acted, boundary);
      at = acted + $urandom_range(1, int'(boundary - acted) - 2);
      meet_soft_reset(at, "pending swap");
      wait (!i2c_request);
      wait_frames(20);
      meet_check_swap(1, "pending swap met by a soft reset");
      host_read_byte(ADDR_SWAP_STATUS, status);
      sb.check(status[SWAP_STATUS_CLEAN], $sformatf("SWAP_STATUS %b, the soft reset must keep the clean state", status));
      wait_frames(20);
      meet_finish(0);
      sb.check(sb.bank_packets[1] == 0, $sformatf("%0d packets of bank 1 after a cancelled swap", sb.bank_packets[1]));
      check_bank_latency(CASE_START);
    endtask

    // SOFT RESET IN THE PROLOGUE
    task automatic test_swap_meet_reset_prologue();
      longint acted;
      longint boundary;
      longint at;
      int packets;
      byte unsigned status;

      meet_bring_up(0);
      sb.check(copy_prologue[1] > 0, "the shadow case has no prologue");
      meet_swap(1, "swap met by a soft reset in its prologue", acted, boundary);
      at = boundary + $urandom_range(1, copy_prologue[1] * cfg_ii - 2);
      meet_soft_reset(at, "prologue");
      packets = sb.bank_packets[1];
      wait (!i2c_request);
      wait_frames(20);
      meet_check_swap(0, "soft reset in the prologue");
      host_read_byte(ADDR_SWAP_STATUS, status);
      sb.check(status[SWAP_STATUS_CLEAN], $sformatf("SWAP_STATUS %b, bank 0 must stay clean", status));
      wait_frames(20);
      meet_finish(0);
      sb.check(sb.bank_packets[1] >= packets + 40, $sformatf("%0d packets of bank 1 after the restart, 40 frames sent",
                                                             sb.bank_packets[1] - packets));
      check_bank_latency(CASE_SHADOW);
    endtask

    // CONFIGURE REQUEST IN THE PROLOGUE
    task automatic test_swap_meet_config_prologue();
      longint acted;
      longint boundary;
      longint at;
      longint avoid[$];
      int invalid;
      int packets;

      meet_bring_up(0);
      sb.check(copy_prologue[1] > 0, "the shadow case has no prologue");
      meet_swap(1, "swap met by a configure request in its prologue", acted, boundary);

      // The frame of the boundary is the last one, because strobes in STOPPING are dropped
      wait_until(boundary - 2);
      swap_traffic_stop = 1;
      avoid.push_back(slot(0) + 1);
      avoid.push_back(slot(0) + sb.read_offset);
      at = safe_cycle(boundary + FE_WORDS + 1, avoid);
      wait_until(at);
      bd_write_ctrl(case_ctrl(CASE_SHADOW, 0), 1);
      invalid = meet_invalidate(cycle);
      $display("cycle %0d: RUN cleared in the prologue, %0d frames in flight", cycle, invalid);
      sb.check(invalid >= 2, $sformatf("%0d frames in flight when RUN was cleared, expected one of each bank", invalid));
      wait (u_fe.requested == 0);
      wait_state(SEQ_CONFIG, sb.timeout + 3 * cfg_ii, "stop after RUN cleared");
      wait (!i2c_request);
      drain();
      sb.check(sb.pending.size() == 0, $sformatf("%0d frames without packet in CONFIG", sb.pending.size()));
      meet_check_swap(0, "configure request in the prologue");

      // The next start runs the kernel of bank 1 from period 0
      packets = sb.bank_packets[1];
      meet_arm(CASE_SHADOW);
      meet_traffic();
      wait_frames(30);
      meet_finish(0);
      sb.check(sb.bank_packets[1] >= packets + 30, $sformatf("%0d packets of bank 1 after the restart, 30 frames sent",
                                                             sb.bank_packets[1] - packets));
      check_bank_latency(CASE_SHADOW);
    endtask

    // ECC ALARM IN THE PROLOGUE
    // A double error in a schedule word of the new bank's prologue, executed in the boundary
    // period. The step is early enough to fall before the last egress step of the old frame
    // still in flight, so frames of both banks are flagged.
    task automatic test_swap_meet_ecc_prologue();
      longint acted;
      longint boundary;
      longint executed;
      int last_step;
      int tile = -1;
      int step = -1;
      int flagged[2] = '{0, 0};
      int uncorrected;
      logic [MEM_W-1:0] original;
      byte unsigned status;

      meet_bring_up(0);
      sb.check(copy_prologue[1] > 0, "the shadow case has no prologue");
      sb.check(sb.cap1_offset == START_LAT + case_egress_time(CASE_START) + 1 &&
               sb.cap1_offset == START_LAT + case_egress_time(CASE_SHADOW) + 1,
               "the ECC flag is booked with one egress time, and the banks differ in it");

      // Prologue word in 1 to the old frame's last egress step, a non-zero one where there is any
      last_step = sb.cap1_offset - cfg_ii - START_LAT;
      if (last_step > cfg_ii - 2) last_step = cfg_ii - 2;
      sb.check(last_step >= 1, $sformatf("old frames leave the egress before step 1 of the next period (%0d)", last_step));
      if (last_step < 1) finish_test();
      for (int s = 1; s <= last_step && tile < 0; s++)
        for (int t = 0; t < TILES && tile < 0; t++)
          if (bank_case_sched[CASE_SHADOW][t][s] != '0) begin
            tile = t;
            step = s;
          end
      if (tile < 0) begin
        tile = $urandom_range(0, TILES - 1);
        step = $urandom_range(1, last_step);
      end
      $display("target: bank 1 schedule word %0d of tile %0d, executed in the boundary period", step, tile);

      // The SWAP write is still on the bus at the boundary, so the plant does not wait for it
      meet_swap(1, "swap met by an ECC alarm in its prologue", acted, boundary);
      executed = boundary + START_LAT + step;
      wait_until(boundary + 1);
      sb.check(cycle + SAFE_DISTANCE <= executed - READ_AHEAD,
               $sformatf("double error planted at %0d, read for execution at %0d", cycle, executed - READ_AHEAD));
      uncorrected = bd_counter(CNT_ECC_UNCORRECTED);
      original = bd_read_mem(tile, 0, step, 1);
      bd_write_mem(tile, 0, step, original ^ bit_flips(2, SCHED_DATA_W + SCHED_ECC_W), 1);
      sb.add_ecc_execution(executed);
      foreach (sb.pending[i]) if (sb.ecc_expected(sb.pending[i]) == 1) flagged[sb.pending[i].bank]++;
      $display("cycle %0d: double error planted, executed in %0d; frames to flag: %0d of bank 0, %0d of bank 1", cycle,
               executed, flagged[0], flagged[1]);
      sb.check(flagged[0] > 0 && flagged[1] > 0,
               $sformatf("frames to flag: %0d of bank 0 and %0d of bank 1, expected both", flagged[0], flagged[1]));
      wait_until(executed + SAFE_DISTANCE);
      bd_write_mem(tile, 0, step, original, 1);
      wait (!i2c_request);

      wait_frames(30);
      meet_finish(1);
      sb.check(sb.ecc_flagged == flagged[0] + flagged[1],
               $sformatf("%0d frames with the ECC flag, expected %0d", sb.ecc_flagged, flagged[0] + flagged[1]));
      sb.check(alarm === 1'b1, "alarm not raised by the double error in the prologue");
      sb.check(bd_counter(CNT_ECC_UNCORRECTED) > uncorrected, "the uncorrectable execution read was not counted");
      host_read_byte(ADDR_STATUS, status);
      sb.check(status[STATUS_ALARM], $sformatf("STATUS %b after the double error", status));
      meet_check_swap(0, "ECC alarm in the prologue");
      check_bank_latency(CASE_START);
      check_bank_latency(CASE_SHADOW);
    endtask

    // SELF-TEST AROUND THE BOUNDARY
    // The golden frame of a command in cycle AT takes the first slot from AT on, and is run and
    // compared by BANK
    task automatic meet_golden(longint at, int bank, string label);
      int latents[LATENTS];
      longint limit;
      int value;

      sb.expect_golden(meet_cells, at, at + cfg_ii - 1);
      reload_model_frame(bank, meet_cells, latents);
      foreach (latents[n]) sb.golden_latent[n] = latents[n][ACT_W-1:0];
      limit = at + sb.timeout + 4 * cfg_ii;
      while (sb.golden_armed && cycle < limit) @(negedge clk);
      sb.check(!sb.golden_armed, $sformatf("%s: no self-test packet within %0d cycles of S", label, limit - at));
      wait (!i2c_request);
      repeat (cfg_ii) @(negedge clk);
      meet_selftests++;
      check_selftest_status(1, {label, ": "});
      host_read_counter(ADDR_SIGNATURE_SEEN_LO, value);
      sb.check(value == meet_signature[bank], $sformatf("%s: SIGNATURE_SEEN %h, model of bank %0d %h", label, value, bank,
                                                        meet_signature[bank]));
      $display("cycle %0d: %s: golden frame of slot %0d on bank %0d", cycle, label, slot_from(at), bank);
    endtask

    task automatic test_swap_meet_selftest();
      longint acted;
      longint boundary;
      longint at;
      int value;
      int missing;

      meet_bring_up(1);

      // Bank 0 alone, the command over I2C
      command(CMD_SELFTEST, at);
      meet_golden(at, 0, "self-test on bank 0");

      // Command while the swap is pending: the golden frame takes the boundary slot
      meet_swap(1, "swap with a self-test in its boundary slot", acted, boundary);
      at = acted + $urandom_range(1, int'(boundary - acted) - 1);
      wait_until(at);
      bd_strobe(STROBE_SELFTEST);
      sb.check(slot_from(at) == boundary, $sformatf("self-test in S %0d, golden slot %0d, boundary %0d", at, slot_from(at),
                                                    boundary));
      meet_golden(at, 1, "self-test in the boundary slot");
      meet_check_swap(0, "self-test in the boundary slot");

      // Bank 0 again in CONFIG, then a command in the boundary period, whose golden frame takes
      // the first kernel period of bank 1
      swap_traffic_stop = 1;
      wait (u_fe.requested == 0);
      check_counter(CNT_MISSING, 0, "MISSING");
      drain();
      bd_write_ctrl(case_ctrl(CASE_SHADOW, 0), 1);
      wait_state(SEQ_CONFIG, 4 * cfg_ii + 64, "stop after the first swap");
      missing = bd_counter(CNT_MISSING);
      host_write_byte(ADDR_BANK, 8'd0, "BANK 0 in CONFIG");
      check_refused(0, "BANK 0 written in CONFIG");
      check_bank_reads(0, "BANK 0 written in CONFIG");
      swap_active = 0;
      active_bank = 0;
      sb.start_banks(0);
      meet_arm(CASE_START);
      meet_traffic();
      wait_until(slot(4));
      meet_swap(1, "swap with a self-test after its boundary", acted, boundary);
      at = boundary + $urandom_range(1, cfg_ii - 2);
      wait_until(at);
      bd_strobe(STROBE_SELFTEST);
      meet_golden(at, 1, "self-test in the boundary period");
      meet_check_swap(0, "self-test in the boundary period");

      meet_finish(0, missing);
      host_read_counter(ADDR_CNT_SELFTEST_PASS, value);
      sb.check(value == meet_selftests, $sformatf("SELFTEST_PASS %0d, expected %0d", value, meet_selftests));
      host_read_counter(ADDR_CNT_SELFTEST_FAIL, value);
      sb.check(value == 0, $sformatf("SELFTEST_FAIL %0d, expected 0", value));
      host_read_counter(ADDR_CNT_DISPLACED, value);
      sb.check(value == meet_selftests, $sformatf("DISPLACED %0d, expected %0d", value, meet_selftests));
      sb.check(sb.golden_packets == meet_selftests, $sformatf("%0d self-test packets, expected %0d", sb.golden_packets,
                                                              meet_selftests));
      check_bank_latency(CASE_START);
      check_bank_latency(CASE_SHADOW);
    endtask
