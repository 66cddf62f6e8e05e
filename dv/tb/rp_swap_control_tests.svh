    // SWAP CONTROL OF THE ENCODER
    // Bank 0 runs local64_late and bank 1 holds dense64 with its prologue. Every frame here is a
    // frame of bank 0, so the shared scoreboard checks them with the images of bank 0.
    string reload_paths[4] = '{"dv/tests/cases/local64_late.net", "dv/tests/cases/trig_swap_late_b0.cfg",
                               "dv/tests/cases/dense64.net", "dv/tests/cases/trig_swap_dense_b1.cfg"};

    task automatic reload_bring_up(output int duration);
      apply_reset(4);
      wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT");
      reload_images(reload_paths[0], reload_paths[1], reload_paths[2], reload_paths[3]);
      reload_load_banks();
      u_i2c.fast_bus();
      u_i2c.negedge_drive = 1;
      one_byte_duration(duration);
      arm();
    endtask

    // A swap request aimed at the middle of the period before slot BOUNDARY, not booked
    task automatic pending_swap(int boundary, int duration, output longint acted);
      longint aim = slot(boundary) - cfg_ii / 2;
      wait_until(aim - duration);
      reload_request(acted);
      sb.check(acted > slot(boundary - 1) + 2 && acted < slot(boundary) - 8,
               $sformatf("swap request in S %0d, aimed at %0d, outside the period before slot %0d", acted, aim,
                         slot(boundary)));
    endtask

    // A swap cancelled before its boundary leaves nothing changed but SWAP_STATUS bit 4
    task automatic check_cancelled(string what);
      byte unsigned status;
      byte unsigned refused;
      byte unsigned count;
      reload_read_swap(status, refused, count);
      sb.check(status[SWAP_STATUS_CANCELLED] && !status[SWAP_STATUS_TAKEN] && !status[SWAP_STATUS_PENDING] &&
               !status[SWAP_STATUS_IN_PROGRESS] && !status[SWAP_STATUS_BANK] && refused == 0 && count == 0,
               $sformatf("%s: SWAP_STATUS %b, SWAP_REFUSED %b, SWAP_COUNT %0d, expected cancelled on bank 0", what,
                         status, refused, count));
      check_bank_reads(0, what);
    endtask

    // Pending swap met by a configure request (RUN cleared by backdoor, because an I2C write
    // cannot follow the SWAP write within one period)
    task automatic test_swap_cancel_config();
      int duration;
      int boundary;
      int invalid;
      longint acted;

      reload_bring_up(duration);
      boundary = 4 + (duration + 2 * cfg_ii) / cfg_ii;
      // No strobe from the boundary on, because the block leaves RUN before it
      fork
        u_fe.run(boundary);
        begin
          // The pending swap lasts less than a period, far less than an I2C read, so its status
          // is read only after the cancel
          pending_swap(boundary, duration, acted);
          wait_until(acted + 4);
          bd_write_ctrl(ctrl_signed);
          invalid = sb.invalidate_in_flight(cycle);
          $display("cycle %0d: RUN cleared with the swap pending, %0d frames in flight", cycle, invalid);
          sb.check(cycle < slot(boundary) - 2, $sformatf("RUN cleared at %0d, boundary slot %0d", cycle, slot(boundary)));
        end
      join
      wait_state(SEQ_CONFIG, sb.timeout + 3 * cfg_ii, "stop after RUN cleared");
      drain();
      check_cancelled("swap met by a configure request");

      // The next start runs bank 0 again
      arm();
      u_fe.run(24);
      drain();
      check_swap_status(8'(1 << SWAP_STATUS_CANCELLED), 8'(1 << SWAP_STATUS_CANCELLED | 1 << SWAP_STATUS_BANK),
                        "after the restart");
    endtask

    // Pending swap met by an off-phase strobe: DRAIN cancels it and the frames in flight leave valid
    task automatic test_swap_cancel_offphase();
      int duration;
      int boundary;
      longint acted;

      reload_bring_up(duration);
      boundary = 4 + (duration + 2 * cfg_ii) / cfg_ii;
      fork
        begin
          u_fe.run(boundary);
          u_fe.offphase(-(cfg_ii / 4));
        end
        pending_swap(boundary, duration, acted);
      join
      sb.check(acted < slot(boundary) - cfg_ii / 4, $sformatf("swap request in S %0d after the off-phase strobe at %0d",
                                                              acted, slot(boundary) - cfg_ii / 4));
      wait_state(SEQ_ARMED, sb.timeout + 4 * cfg_ii, "relock after the off-phase strobe");
      drain();
      check_cancelled("swap met by an off-phase strobe");

      sb.arm();
      armed_strobe = cycle + 3;
      u_fe.start_at(armed_strobe);
      u_fe.run(24);
      drain();
      check_counter(CNT_DROPPED, 1, "DROPPED");
    endtask

    // MEMORY COMMANDS IN RUN
    // One command through the staging bytes, its MEM_CMD byte written alone so that its S is known
    task automatic timed_mem_command(logic [1:0] kind, int tile, int addr, int bank, bit write, logic [255:0] data,
                                     int width, output longint acted, output byte unsigned status);
      byte unsigned bytes[$];
      if (write) begin
        for (int k = 0; k < (width + 7) / 8; k++) bytes.push_back(data[8*k+:8]);
        host_write(ADDR_MEM_DATA_FIRST, bytes, "staging bytes");
        bytes.delete();
      end
      bytes.push_back({kind, 4'(tile)});
      bytes.push_back(mem_addr_byte(kind, addr, bank));
      host_write(ADDR_MEM_TARGET, bytes, "memory target");
      command_cycle = -1;
      host_write_byte(ADDR_MEM_CMD, 8'(1 << (write ? MEM_CMD_WRITE : MEM_CMD_READ)), "MEM_CMD");
      acted = command_cycle;
      host_read_byte(ADDR_MEM_STATUS, status);
    endtask

    // Refused commands in RUN, then a write and a read of the shadow bank while an execution
    // read of bank 0 has a single error whose rewrite falls in the reserved step the command takes
    task automatic test_swap_shadow_access();
      int duration;
      int tile = -1;
      int step = -1;
      int shadow_word = BANK_DEPTH - 3;
      int period;
      int corrected;
      bit traffic_stop = 0;
      longint acted;
      longint aim;
      longint landed;
      byte unsigned status;
      byte unsigned target[$];
      logic [255:0] data;
      logic [255:0] seen;
      logic [MEM_W-1:0] original;
      logic [MEM_W-1:0] code;

      reload_bring_up(duration);

      // First executed schedule word of bank 0 away from the frame words
      for (int s = FE_WORDS; s < cfg_ii - 2 && tile < 0; s++)
        for (int t = 0; t < TILES && tile < 0; t++)
          if (reload_sched[0][t][s] != '0) begin
            tile = t;
            step = s;
          end
      sb.check(tile >= 0, "bank 0 has no executed schedule word");
      if (tile < 0) finish_test();
      fork
        while (!traffic_stop) u_fe.run(1);
        begin
          wait_until(slot(4));

          // The active bank and the tables are refused in RUN
          timed_mem_command(MEM_KIND_SCHED, tile, step, 0, 1, 256'(1), SCHED_DATA_W, acted, status);
          sb.check(status[MEM_STATUS_REFUSED] && !status[MEM_STATUS_DONE],
                   $sformatf("write to the active bank in RUN: MEM_STATUS %b, expected refused", status));
          sb.check(bd_read_mem(tile, 0, step, 0) == reload_sched[0][tile][step], "refused write changed the active bank");
          timed_mem_command(MEM_KIND_GAIN, 0, 1, 0, 0, '0, GAIN_DATA_W, acted, status);
          sb.check(status[MEM_STATUS_REFUSED] && !status[MEM_STATUS_DONE],
                   $sformatf("gain table read in RUN: MEM_STATUS %b, expected refused", status));

          // The command's S falls in the middle of PERIOD, so it takes the reserved step of PERIOD.
          // A single error read by the execution of STEP in the period before is rewritten in
          // that same slot unless the command moves it.
          data = 256'({$urandom, $urandom}) & ((256'(1) << SCHED_DATA_W) - 1);
          code = MEM_W'(secded_encode(data, SCHED_DATA_W));
          bytes_for_command(data, SCHED_DATA_W);
          target.push_back({MEM_KIND_SCHED, 4'((tile + 5) % TILES)});
          target.push_back(mem_addr_byte(MEM_KIND_SCHED, shadow_word, 1));
          host_write(ADDR_MEM_TARGET, target, "memory target");
          period = int'((cycle - armed_strobe) / cfg_ii) + 3 + duration / cfg_ii;
          aim = slot(period) + cfg_ii / 2;
          command_cycle = -1;
          fork
            begin
              wait_until(exec_cycle(period - 1, step) - READ_AHEAD - 6);
              original = bd_read_mem(tile, 0, step, 0);
              bd_write_mem(tile, 0, step, original ^ bit_flips(1, SCHED_DATA_W + SCHED_ECC_W), 0);
              corrected = bd_counter(CNT_ECC_CORRECTED);
              $display("cycle %0d: single error in tile %0d schedule word %0d, read in period %0d", cycle, tile, step,
                       period - 1);
            end
            begin
              wait_until(aim - duration);
              host_write_byte(ADDR_MEM_CMD, 8'(1 << MEM_CMD_WRITE), "MEM_CMD");
            end
            begin
              wait (command_cycle >= 0);
              acted = command_cycle;
              landed = -1;
              while (cycle <= acted + cfg_ii + 12 && landed < 0) begin
                if (bd_read_mem((tile + 5) % TILES, 0, shadow_word, 1) == code) landed = cycle;
                @(negedge clk);
              end
            end
          join
          sb.check(acted > slot(period) && acted < slot(period + 1),
                   $sformatf("MEM_CMD in S %0d, outside period %0d", acted, period));
          sb.check(landed >= 0, $sformatf("shadow write of MEM_CMD in S %0d not in the memory by %0d", acted,
                                          acted + cfg_ii + 12));
          host_read_byte(ADDR_MEM_STATUS, status);
          sb.check(status[MEM_STATUS_DONE] && !status[MEM_STATUS_REFUSED] && !status[MEM_STATUS_BUSY],
                   $sformatf("shadow write in RUN: MEM_STATUS %b", status));

          // The rewrite moved to a later slot and still took place
          repeat (4 * cfg_ii) @(negedge clk);
          sb.check(bd_read_mem(tile, 0, step, 0) == original,
                   $sformatf("tile %0d schedule word %0d not rewritten after the shadow command", tile, step));
          sb.check(bd_counter(CNT_ECC_CORRECTED) > corrected, "single error of the execution read not counted");

          // Read back through the staging bytes, also within the bound
          timed_mem_command(MEM_KIND_SCHED, (tile + 5) % TILES, shadow_word, 1, 0, '0, SCHED_DATA_W, acted, status);
          sb.check(status[MEM_STATUS_DONE] && !status[MEM_STATUS_REFUSED] && !status[MEM_STATUS_CE] &&
                   !status[MEM_STATUS_UE], $sformatf("shadow read in RUN: MEM_STATUS %b", status));
          host_fetch(ADDR_MEM_DATA_FIRST, MEM_DATA_BYTES, "staging bytes");
          seen = '0;
          for (int k = 0; k < MEM_DATA_BYTES; k++) seen[8*k+:8] = u_i2c.data_buf[k];
          sb.check(seen == data, $sformatf("shadow word reads back %h, written %h", seen, data));
          traffic_stop = 1;
        end
      join
      drain();
      for (int b = 0; b < MEM_BANKS; b++)
        for (int t = 0; t < TILES; t++)
          for (int s = 0; s < BANK_DEPTH; s++)
            if (!(b == 1 && t == (tile + 5) % TILES && s == shadow_word))
              sb.check(bd_read_mem(t, 0, s, b) == reload_sched[b][t][s] && bd_read_mem(t, 1, s, b) == reload_wgt[b][t][s],
                       $sformatf("tile %0d word %0d of bank %0d changed", t, s, b));
      check_counter(CNT_ECC_UNCORRECTED, 0, "ECC_UNCORRECTED");
    endtask

    task automatic bytes_for_command(logic [255:0] data, int width);
      byte unsigned bytes[$];
      for (int k = 0; k < (width + 7) / 8; k++) bytes.push_back(data[8*k+:8]);
      host_write(ADDR_MEM_DATA_FIRST, bytes, "staging bytes");
    endtask

