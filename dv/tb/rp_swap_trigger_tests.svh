    // SWAP OF THE TRIGGER VARIANT
    localparam int SWAP_PASS_A = 50;  // percent of frames passing in bank 0 and bank 1
    localparam int SWAP_PASS_B = 85;
    localparam int SWAP_PRESCALE_A = 3;
    localparam int SWAP_PRESCALE_B = 2;

    int reload_mean[MEM_BANKS][LATENTS];
    int reload_weight[MEM_BANKS][LATENTS];
    int reload_shift[MEM_BANKS];
    int reload_threshold[MEM_BANKS];
    int reload_prescale[MEM_BANKS];
    bit reload_signed[MEM_BANKS];

    // Checker state: bank and latents of every frame by tag, and the prescale count of the spec
    bit reload_checking;
    int reload_decide_bank;
    int reload_tag_bank[int];
    int reload_tag_latents[int][LATENTS];
    bit reload_fixed[int];  // frame sequence numbers whose latents follow their bank
    int reload_count;
    int reload_decisions[MEM_BANKS];
    int reload_triggers[MEM_BANKS];
    int reload_headers[MEM_BANKS];
    int reload_count_at_boundary[$];
    longint reload_last_header = -1;

    // Scorer settings of BANK from sample frames of its network, written over I2C to its copy
    task automatic reload_scorer(int bank, int prescale_value, int pass_percent, bit is_signed);
      int cells[CELLS];
      int latents[LATENTS];
      longint sums[$];
      byte unsigned bytes[$];
      int shift = 0;
      int threshold;

      for (int n = 0; n < LATENTS; n++) reload_weight[bank][n] = 1 + int'(scorer_draw() % 255);
      foreach (cells[j]) cells[j] = int'(scorer_draw() % (1 << CELL_W));
      reload_model_frame(bank, cells, latents);
      foreach (latents[n]) reload_mean[bank][n] = (latents[n] + int'(scorer_draw() % 33) - 16) & 8'hFF;
      reload_model_scorer(bank, reload_mean[bank], reload_weight[bank], 0, 0, prescale_value, int'(is_signed));
      for (int s = 0; s < CALIBRATION_FRAMES; s++) begin
        foreach (cells[j]) cells[j] = int'(scorer_draw() % (1 << CELL_W));
        reload_model_frame(bank, cells, latents);
        sums.push_back(reload_model_sum(bank, latents));
      end
      sums.sort();
      while ((sums[CALIBRATION_FRAMES*3/4] >> shift) > 200) shift++;
      threshold = int'(sums[CALIBRATION_FRAMES*(100-pass_percent)/100] >> shift);
      if (threshold > 254) threshold = 254;
      reload_shift[bank] = shift;
      reload_threshold[bank] = threshold;
      reload_prescale[bank] = prescale_value;
      reload_signed[bank] = is_signed;
      reload_model_scorer(bank, reload_mean[bank], reload_weight[bank], shift, threshold, prescale_value, int'(is_signed));
      $display("bank %0d scorer: shift %0d, threshold %0d, prescale %0d, latents signed %0d", bank, shift, threshold,
               prescale_value, is_signed);

      host_write_byte(ADDR_HOST_BANK, 8'(bank), "HOST_BANK");
      foreach (reload_mean[bank][n]) bytes.push_back(byte'(reload_mean[bank][n]));
      foreach (reload_weight[bank][n]) bytes.push_back(byte'(reload_weight[bank][n]));
      bytes.push_back(byte'(shift));
      bytes.push_back(byte'(threshold));
      bytes.push_back(byte'(prescale_value));
      host_write(ADDR_SCORE_MEAN_FIRST, bytes, "scorer configuration");
      host_fetch(ADDR_SCORE_MEAN_FIRST, SCORER_BYTES, "scorer configuration");
      for (int i = 0; i < SCORER_BYTES; i++)
        sb.check(u_i2c.data_buf[i] == bytes[i], $sformatf("bank %0d scorer register %h reads %h, written %h", bank,
                                                          ADDR_SCORE_MEAN_FIRST + i, u_i2c.data_buf[i], bytes[i]));
    endtask

    // Scoreboard view of one bank: its network for new frames, its scorer and timing for decisions
    function automatic void reload_decide_with(int bank);
      reload_model_select(bank);
      tsb.configure(reload_mean[bank], reload_weight[bank], reload_shift[bank], reload_threshold[bank], reload_prescale[bank],
                    reload_signed[bank]);
      sb.configure(reload_ii[bank], reload_periods[bank], reload_step[bank]);
      bank_case_selected();
      reload_decide_bank = bank;
    endfunction

    // The shared scoreboards know one network and one scorer at a time. This process gives every
    // frame the latents of its own bank once its raw words are seen, and switches the decision
    // settings once the oldest undecided frame belongs to the other bank. Frames of the two banks
    // reach their decisions at least 16 cycles apart, so no decision can fall on the wrong side.
    // It also checks, from the specification alone, every score and trigger bit by the frame's
    // bank with one prescale count across the swaps, and the bank bit of every readout header.
    task automatic reload_checker();
      bit header_was;
      while (reload_checking) begin
        @(negedge clk);
        #1;

        // Latents of each frame by its bank
        foreach (sb.pending[i]) begin
          rp_frame f = sb.pending[i];
          int cells[CELLS];
          int latents[LATENTS];
          int bank;
          if (reload_fixed.exists(int'(f.seq)) || cycle < f.strobe + FE_WORDS + 1) continue;
          reload_fixed[int'(f.seq)] = 1;
          bank = bank_of_slot(f.strobe);
          sb.check(tsb.raw_seen.exists(int'(f.tag)), $sformatf("no raw frame seen for tag %0d", f.tag));
          if (!tsb.raw_seen.exists(int'(f.tag))) continue;
          foreach (cells[j]) cells[j] = int'(tsb.raw_seen[int'(f.tag)][CELL_W*j+:CELL_W]);
          reload_model_frame(bank, cells, latents);
          foreach (latents[n]) f.latent[n] = latents[n][ACT_W-1:0];
          f.bank = bank;
          reload_tag_bank[int'(f.tag)] = bank;
          reload_tag_latents[int'(f.tag)] = latents;
        end

        // Decision settings follow the oldest undecided frame
        if (sb.pending.size() > 0 && bank_of_slot(sb.pending[0].strobe) != reload_decide_bank) begin
          $display("cycle %0d: decisions from tag %0d on by bank %0d, prescale count %0d", cycle, sb.pending[0].tag,
                   bank_of_slot(sb.pending[0].strobe), reload_count);
          reload_count_at_boundary.push_back(reload_count);
          reload_decide_with(bank_of_slot(sb.pending[0].strobe));
        end

        // Scores and trigger bits at the pins
        if (trig_valid === 1'b1) begin
          int tag = int'(trig_tag);
          if (!reload_tag_bank.exists(tag)) sb.check(0, $sformatf("trigger output tag %0d at cycle %0d of no frame seen",
                                                                tag, cycle));
          else begin
            int bank = reload_tag_bank[tag];
            int latents[LATENTS] = reload_tag_latents[tag];
            int score = reload_model_score(bank, latents);
            bit pass = score > reload_threshold[bank];
            bit keep = pass && reload_count == 0 && !trig_flags[FLAG_INVALID];
            sb.check(trig_score == 8'(score), $sformatf("tag %0d of bank %0d at cycle %0d: score %0d, bank gives %0d",
                                                        tag, bank, cycle, trig_score, score));
            sb.check(trig_bit == keep, $sformatf("tag %0d of bank %0d at cycle %0d: trigger bit %b, expected %b (score %0d, threshold %0d, prescale count %0d of %0d)",
                                                 tag, bank, cycle, trig_bit, keep, score, reload_threshold[bank],
                                                 reload_count, reload_prescale[bank]));
            reload_count = reload_prescale[bank] <= 1 || reload_count + 1 >= reload_prescale[bank] ? 0 : reload_count + 1;
            reload_decisions[bank]++;
            if (trig_bit) reload_triggers[bank]++;
          end
        end

        // Bank bit of each readout header, once per header offered
        if (ro_valid === 1'b1 && ro_first === 1'b1 && !header_was) begin
          int tag = int'(ro_data[15:8]);
          if (!reload_tag_bank.exists(tag)) sb.check(0, $sformatf("readout header tag %0d of no frame seen", tag));
          else begin
            sb.check(ro_data[READOUT_HEADER_BANK] == reload_tag_bank[tag][0],
                     $sformatf("readout header %h at cycle %0d: bank bit %b, frame of bank %0d", ro_data, cycle,
                               ro_data[READOUT_HEADER_BANK], reload_tag_bank[tag]));
            reload_headers[reload_tag_bank[tag]]++;
          end
        end
        header_was = ro_valid === 1'b1 && ro_first === 1'b1 && ro_ready !== 1'b1;
      end
    endtask

    // Bank 0 runs local64_late and bank 1 dense64, each with its own scorer. A swap into bank 1
    // and one back, with frames at full rate throughout: every decision, score and packet by the
    // bank of its frame, and the prescale count running on across both boundaries.
    task automatic test_swap_scorer();
      string net_a;
      string cfg_a;
      string net_b;
      string cfg_b;
      int duration;
      int first_boundary;
      int second_boundary;
      int frames;
      int missing;
      byte unsigned status;
      byte unsigned refused;
      byte unsigned count;
      bit traffic_stop = 0;

      if (!$value$plusargs("reload_net_a=%s", net_a)) net_a = "dv/tests/cases/local64_late.net";
      if (!$value$plusargs("reload_cfg_a=%s", cfg_a)) cfg_a = "dv/tests/cases/trig_swap_late_b0.cfg";
      if (!$value$plusargs("reload_net_b=%s", net_b)) net_b = "dv/tests/cases/dense64.net";
      if (!$value$plusargs("reload_cfg_b=%s", cfg_b)) cfg_b = "dv/tests/cases/trig_swap_dense_b1.cfg";

      apply_reset(4);
      wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT");
      reload_images(net_a, cfg_a, net_b, cfg_b);
      reload_ctrl[1] = 8'(1 << CTRL_LATENT_SIGNED);
      reload_load_banks();

      // Scorer copies over I2C, bank 0 last so that bank 1, the shadow, is clean first
      u_i2c.fast_bus();
      u_i2c.negedge_drive = 1;
      // A pass takes 16,384 cycles while stopped, and the write of the other copy takes about as
      // long, so the clean state is read between the two.
      reload_scorer(1, SWAP_PRESCALE_B, SWAP_PASS_B, 1);
      // The read-back can outlast a pass, so the last setting is written again before the status
      host_write_byte(ADDR_PRESCALE, 8'(SWAP_PRESCALE_B), "PRESCALE of bank 1 again");
      check_swap_status(8'h00, 8'(1 << SWAP_STATUS_CLEAN | 1 << SWAP_STATUS_BANK | 1 << SWAP_STATUS_PENDING),
                        "scorer of bank 1 just written");
      reload_scorer(0, SWAP_PRESCALE_A, SWAP_PASS_A, 0);
      host_write_byte(ADDR_HOST_BANK, 8'd0, "HOST_BANK");
      reload_wait_clean("bank 1 after its scorer writes");
      reload_decide_with(0);
      rp_model_trig_reset();

      one_byte_duration(duration);
      arm();
      reload_checking = 1;
      reload_decide_bank = 0;

      // Boundaries with the prescale count at 2 of 3 (above the new prescale of 2) and at 1 of 2
      first_boundary = 4 + (duration + 2 * cfg_ii) / cfg_ii;
      while (first_boundary % SWAP_PRESCALE_A != 2) first_boundary++;
      frames = u_fe.frames;
      fork
        reload_checker();
        while (!traffic_stop) u_fe.run(1);
        begin
          reload_at_slot(first_boundary, duration, 1);
          wait_until(slot(first_boundary + reload_prologue[1] + 3));
          reload_read_swap(status, refused, count);
          sb.check(status[SWAP_STATUS_TAKEN] && !status[SWAP_STATUS_PENDING] && !status[SWAP_STATUS_IN_PROGRESS] &&
                   status[SWAP_STATUS_BANK] && !status[SWAP_STATUS_CANCELLED] && refused == 0 && count == 1,
                   $sformatf("after the first swap: SWAP_STATUS %b, SWAP_REFUSED %b, SWAP_COUNT %0d", status, refused,
                             count));
          check_bank_reads(1, "after the first swap");

          // Bank 0 took its scorer writes less than a pass before, so the swap back waits for it
          reload_wait_clean("bank 0 before the swap back");

          second_boundary = int'((cycle - armed_strobe) / cfg_ii) + 2 + (duration + 2 * cfg_ii) / cfg_ii;
          if ((second_boundary - first_boundary) % 2 == 1) second_boundary++;
          reload_at_slot(second_boundary, duration, 0);
          wait_until(slot(second_boundary + reload_prologue[0] + 3));
          reload_read_swap(status, refused, count);
          sb.check(status[SWAP_STATUS_TAKEN] && !status[SWAP_STATUS_BANK] && refused == 0 && count == 2,
                   $sformatf("after the second swap: SWAP_STATUS %b, SWAP_REFUSED %b, SWAP_COUNT %0d", status, refused,
                             count));
          check_bank_reads(0, "after the second swap");
          wait_until(slot(second_boundary + 30));
          traffic_stop = 1;
        end
      join_any
      wait (traffic_stop);
      wait (u_fe.requested == 0);

      // The block stays in RUN while the readout drains, so every slot after the last strobe
      // counts in MISSING. The count is taken before the first of them.
      missing = bd_counter(CNT_MISSING);
      drain();
      frames = u_fe.frames - frames;
      reload_checking = 0;
      @(negedge clk);

      final_checks();
      for (int b = 0; b < MEM_BANKS; b++)
        $display("bank %0d: %0d decisions, %0d triggers, %0d readout headers", b, reload_decisions[b], reload_triggers[b],
                 reload_headers[b]);
      sb.check(reload_decisions[1] == second_boundary - first_boundary,
               $sformatf("%0d decisions by bank 1, expected %0d", reload_decisions[1], second_boundary - first_boundary));
      sb.check(reload_decisions[0] == frames - (second_boundary - first_boundary),
               $sformatf("%0d decisions by bank 0, expected %0d", reload_decisions[0],
                         frames - (second_boundary - first_boundary)));
      sb.check(reload_headers[0] > 0 && reload_headers[1] > 0, $sformatf("readout headers of bank 0: %0d, of bank 1: %0d",
                                                                     reload_headers[0], reload_headers[1]));
      sb.check(reload_count_at_boundary.size() == 2 && reload_count_at_boundary[0] == 2 && reload_count_at_boundary[1] == 1,
               $sformatf("prescale counts %p at the boundaries, expected 2 and 1", reload_count_at_boundary));
      sb.check(tsb.flag_count[FLAG_INVALID] == 0 && tsb.flag_count[FLAG_ECC] == 0 && bd_counter(CNT_DROPPED) == 0 &&
               missing == 0,
               $sformatf("invalid %0d, ECC %0d, DROPPED %0d, MISSING %0d around the swaps, expected 0",
                         tsb.flag_count[FLAG_INVALID], tsb.flag_count[FLAG_ECC], bd_counter(CNT_DROPPED), missing));
    endtask
