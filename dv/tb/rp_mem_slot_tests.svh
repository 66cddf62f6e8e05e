    // MEMORY COMMANDS AT EVERY PHASE OF THE PERIOD
    // Bank 0 runs the case and bank 1 holds random codewords. Each command is one write of
    // MEM_TARGET, MEM_ADDR and MEM_CMD, placed so that the MEM_CMD byte acts in a chosen cycle of
    // the period, and the slot it took is the last slot at the tiles before the array's answer.
    localparam int PHASE_BOUND_EXTRA = 12;  // a command in RUN completes within II + 12 cycles of MEM_CMD
    localparam int PHASE_CMD_BYTES = 3;  // MEM_TARGET, MEM_ADDR, MEM_CMD
    localparam int PHASE_POSITIONS = 2 * MEM_DEPTH;  // scrub addresses, memory in the LSB
    localparam int PHASE_REWRITE_SLOTS = 3;  // held slot finds the error, the next arms it, the one after rewrites
    localparam int PHASE_SAMPLES = 6;  // errors planted in random shadow words after the sweep
    localparam int PHASE_SAMPLES_WRITTEN = 2;  // and in words the host wrote
    localparam int PHASE_SPACING = 6;  // scrub addresses between two of those errors
    localparam int PHASE_CLEAN_SLACK = 2;  // periods kept from the bounds of the clean state

    typedef struct {
      bit write;
      int tile;
      bit weight;
      int step;
      int offset;
      longint acted;
      longint answer;
      longint slot;  // access cycle of the slot taken
      int slot_index;
      int addr;  // scrub address of that slot
      bit late;  // a slot passed between S and the one taken
      int plant;  // index of the error planted at the slot's address, or -1
    } phase_cmd_t;

    typedef struct {
      int tile;
      bit weight;
      int step;
      logic [MEM_W-1:0] clean;
      longint planted;
      longint due;  // rewrite expected by this cycle, or -1 for the pass bound alone
      longint limit;
      longint restored;
    } phase_plant_t;

    logic [MEM_W-1:0] phase_image[TILES][2][BANK_DEPTH];  // bank 1 as the bench wrote it
    bit phase_used[TILES][2][BANK_DEPTH];
    phase_cmd_t phase_cmds[$];
    phase_plant_t phase_plants[$];
    int phase_lead;  // transfer start to S of its third data byte
    int phase_read_len;  // one-byte register read from start to end
    longint phase_last_write = -1;
    bit phase_follow_stop;

    function automatic logic [255:0] staging_data(int width);
      logic [255:0] data = '0;
      foreach (staging[k]) data[8*k+:8] = staging[k];
      return data & ((256'(1) << width) - 1);
    endfunction

    function automatic string phase_memory(bit weight);
      if (weight) return "weight";
      return "schedule";
    endfunction

    function automatic string phase_kind(bit write);
      if (write) return "write";
      return "read";
    endfunction

    function automatic string phase_note(bit on, string text);
      if (on) return text;
      return "";
    endfunction

    function automatic int phase_width(bit weight);
      return weight ? WGT_DATA_W : SCHED_DATA_W;
    endfunction

    function automatic logic [255:0] phase_data(int tile, bit weight, int step);
      return 256'(phase_image[tile][weight][step]) & ((256'(1) << phase_width(weight)) - 1);
    endfunction

    function automatic int phase_position(int step, bit weight);
      return 2 * (BANK_DEPTH + step) + int'(weight);
    endfunction

    function automatic int phase_mod(longint value, int period);
      return int'(((value % period) + period) % period);
    endfunction

    function automatic int phase_fresh_step(int tile, bit weight);
      int step;
      do step = $urandom_range(0, BANK_DEPTH - 1); while (phase_used[tile][weight][step]);
      phase_used[tile][weight][step] = 1;
      return step;
    endfunction

    // Random codewords in bank 1 of every tile, one tile a cycle
    task automatic phase_load_shadow();
      for (int t = 0; t < tile_count; t++) begin
        for (int w = 0; w < 2; w++)
          for (int s = 0; s < BANK_DEPTH; s++) begin
            logic [255:0] data = 256'({$urandom, $urandom}) & ((256'(1) << phase_width(w[0])) - 1);
            phase_image[t][w][s] = MEM_W'(secded_encode(data, phase_width(w[0])));
            phase_used[t][w][s] = 0;
            bd_write_mem(t, w[0], s, phase_image[t][w][s], 1);
          end
        @(negedge clk);
      end
    endtask

    // Restorations of the planted words, seen at every falling edge
    task automatic phase_follow_plants();
      while (!phase_follow_stop) begin
        @(negedge clk);
        foreach (phase_plants[i])
          if (phase_plants[i].restored < 0 &&
              bd_read_mem(phase_plants[i].tile, phase_plants[i].weight, phase_plants[i].step, 1) == phase_plants[i].clean)
            phase_plants[i].restored = cycle;
      end
    endtask

    function automatic bit phase_plant_open();
      foreach (phase_plants[i]) if (phase_plants[i].restored < 0) return 1;
      return 0;
    endfunction

    task automatic phase_plant(int tile, bit weight, int step, longint due, output int index);
      phase_plant_t p;
      int width = phase_width(weight) + (weight ? WGT_ECC_W : SCHED_ECC_W);
      p.tile = tile;
      p.weight = weight;
      p.step = step;
      p.clean = phase_image[tile][weight][step];
      p.planted = cycle;
      p.due = due;
      p.limit = cycle + longint'(SCRUB_PASS + PHASE_REWRITE_SLOTS) * cfg_ii;
      p.restored = -1;
      bd_write_mem(tile, weight, step, p.clean ^ bit_flips(1, width), 1);
      phase_plants.push_back(p);
      index = phase_plants.size() - 1;
    endtask

    // Scrub address of the slot in cycle AT or later, from the last slot seen, with no command
    // or rewrite in between
    function automatic int phase_predicted(longint at);
      longint slots = (at - slot_cycles[$] + cfg_ii - 1) / cfg_ii;
      return phase_mod(slot_addrs[$] + slots, PHASE_POSITIONS);
    endfunction

    // S for OFFSET after the lead of a transfer. With SHADOW the slots that the command can take
    // must carry shadow-bank addresses, so the error planted after it is in the shadow bank.
    function automatic longint phase_aim(int offset, bit shadow);
      longint aim = cycle + phase_lead + SAFE_DISTANCE;
      aim += phase_mod(offset - (aim - armed_strobe), cfg_ii);
      if (shadow)
        for (int n = 0; n < PHASE_POSITIONS; n++) begin
          int first = phase_predicted(aim);
          if (first >= 2 * BANK_DEPTH && first + 2 < PHASE_POSITIONS) break;
          aim += cfg_ii;
        end
      return aim;
    endfunction

    // One command whose MEM_CMD byte acts at OFFSET in the period. An error is planted in the
    // word of the command's tile that the slot it took was to scrub, when that word is in the
    // shadow bank, and the held slot must find it.
    task automatic phase_command(bit write, int tile, bit weight, int step, int offset, bit shadow, string label);
      phase_cmd_t c;
      byte unsigned bytes[$];
      logic [1:0] kind = weight ? MEM_KIND_WGT : MEM_KIND_SCHED;
      int width = phase_width(weight);
      logic [MEM_W-1:0] code = MEM_W'(secded_encode(staging_data(width), width));
      longint aim;
      int corrected;
      mem_answer_t answer;
      string what;

      c = '{write: write, tile: tile, weight: weight, step: step, offset: offset, acted: -1, answer: -1, slot: -1,
            slot_index: -1, addr: -1, late: 0, plant: -1};
      what = $sformatf("%s %s of tile %0d %s word %0d at phase %0d", label, phase_kind(write), tile, phase_memory(weight),
                       step, offset);
      if (!write)
        sb.check(phase_data(tile, weight, step) != staging_data(MEM_DATA_BYTES * 8),
                 $sformatf("%s: the word equals the staging bytes, so the read would not show", what));
      bytes = '{{kind, 4'(tile)}, 8'(bd_word(1, step)), 8'(1 << (write ? MEM_CMD_WRITE : MEM_CMD_READ))};
      aim = phase_aim(offset, shadow);
      wait_until(aim - phase_lead);
      byte_cycles.delete();
      fork
        host_write(ADDR_MEM_TARGET, bytes, "memory command");
        begin
          while (byte_cycles.size() < PHASE_CMD_BYTES && cycle < aim + cfg_ii) @(negedge clk);
          if (byte_cycles.size() >= PHASE_CMD_BYTES) c.acted = byte_cycles[PHASE_CMD_BYTES-1];
          wait_until(c.acted);
          answer = bd_mem_answer();
          while (!answer.done && !answer.refused && cycle < c.acted + 3 * cfg_ii) begin
            @(negedge clk);
            answer = bd_mem_answer();
          end
          if (answer.done || answer.refused) begin
            c.answer = cycle;
            sb.check(answer == '{done: 1, default: 0},
                     $sformatf("%s: answer at %0d with done %b, refused %b, corrected %b, uncorrectable %b", what, cycle,
                               answer.done, answer.refused, answer.ce, answer.ue));
            for (int j = slot_cycles.size() - 1; j >= 0 && c.slot_index < 0; j--)
              if (slot_cycles[j] < c.answer) c.slot_index = j;
            if (c.slot_index >= 0) begin
              c.slot = slot_cycles[c.slot_index];
              c.addr = slot_addrs[c.slot_index];
              c.late = c.slot_index > 0 && slot_cycles[c.slot_index-1] >= c.acted;
            end
            if (write) begin
              sb.check(bd_read_mem(tile, weight, step, 1) == code,
                       $sformatf("%s: word holds %h at the answer, codeword %h", what, bd_read_mem(tile, weight, step, 1),
                                 code));
              phase_image[tile][weight][step] = code;
            end
            if (c.slot >= 0 && c.addr >= 2 * BANK_DEPTH && !phase_plant_open() &&
                cycle <= c.slot + cfg_ii - SAFE_DISTANCE) begin
              corrected = bd_counter(CNT_ECC_CORRECTED);
              phase_plant(tile, c.addr[0], c.addr / 2 - BANK_DEPTH, c.slot + longint'(PHASE_REWRITE_SLOTS) * cfg_ii + 2,
                          c.plant);
            end
          end
        end
      join

      sb.check(c.acted == aim, $sformatf("%s: MEM_CMD acts in %0d, aimed at %0d", what, c.acted, aim));
      sb.check(c.answer >= 0 && c.answer - c.acted + 2 <= cfg_ii + PHASE_BOUND_EXTRA,
               $sformatf("%s: MEM_CMD in S %0d, answer at %0d, done in MEM_STATUS %0d cycles after the write, bound %0d",
                         what, c.acted, c.answer, c.answer - c.acted + 2, cfg_ii + PHASE_BOUND_EXTRA));
      sb.check(c.slot >= c.acted, $sformatf("%s: MEM_CMD in S %0d, answer at %0d after the slot of %0d", what, c.acted,
                                            c.answer, c.slot));
      if (write) phase_last_write = c.acted;
      else begin
        logic [255:0] seen = '0;
        logic [255:0] expected = phase_data(tile, weight, step);
        host_fetch(ADDR_MEM_DATA_FIRST, (width + 7) / 8, "staging bytes");
        for (int k = 0; k < (width + 7) / 8; k++) seen[8*k+:8] = u_i2c.data_buf[k];
        sb.check(seen == expected, $sformatf("%s: staging bytes %h, word holds %h", what, seen, expected));
        foreach (staging[k]) staging[k] = expected[8*k+:8];
      end

      // The held slot finds the error, the next arms it and the one after rewrites it
      if (c.plant >= 0) begin
        phase_plant_t p = phase_plants[c.plant];
        wait_until(p.due);
        p = phase_plants[c.plant];
        sb.check(p.restored >= 0 && p.restored <= p.due,
                 $sformatf("%s: error at scrub address %0d (tile %0d %s word %0d) after the slot of %0d not rewritten by %0d",
                           what, c.addr, tile, phase_memory(c.addr[0]), c.addr / 2, c.slot, p.due));
        if (p.restored >= 0)
          sb.check(bd_counter(CNT_ECC_CORRECTED) - corrected == 1,
                   $sformatf("%s: ECC_CORRECTED moved by %0d for the planted error", what,
                             bd_counter(CNT_ECC_CORRECTED) - corrected));
      end
      $display("cycle %0d: %s: S %0d, slot %0d (phase %0d%s, address %0d), answer %0d, done %0d cycles after the write%s",
               cycle, what, c.acted, c.slot, phase_mod(c.slot - armed_strobe, cfg_ii), phase_note(c.late, ", a later period"),
               c.addr, c.answer, c.answer - c.acted + 2, phase_note(c.plant >= 0, ", error planted at its address"));
      phase_cmds.push_back(c);
    endtask

    // A write at OFFSET, then a read at OFFSET: a fresh word on even offsets, the word written
    // at the offset before on odd ones
    task automatic phase_pair(int offset, int tile, bit shadow, ref int last_tile, ref bit last_weight, ref int last_step,
                              input string label);
      bit weight = offset[0];
      int step = phase_fresh_step(tile, weight);
      phase_command(1, tile, weight, step, offset, shadow, label);
      if (offset % 2 == 0 || last_tile < 0) begin
        int read_tile = (tile + TILES / 2) % TILES;
        phase_command(0, read_tile, !weight, phase_fresh_step(read_tile, !weight), offset, shadow, label);
      end else phase_command(0, last_tile, last_weight, last_step, offset, shadow, label);
      last_tile = tile;
      last_weight = weight;
      last_step = step;
    endtask

    function automatic void add_once(ref int values[$], input int value);
      foreach (values[i]) if (values[i] == value) return;
      values.push_back(value);
    endfunction

    // Phases at which the first slot after S is no longer caught, with the phase before each,
    // where the command reaches the tiles in the cycle of that slot and in the cycle before
    function automatic void phase_critical(ref int offsets[$]);
      int late[2][II_MAX];
      foreach (late[w, k]) late[w][k] = -1;
      foreach (phase_cmds[i]) late[phase_cmds[i].write][phase_cmds[i].offset] = int'(phase_cmds[i].late);
      for (int w = 0; w < 2; w++)
        for (int k = 0; k < cfg_ii; k++) begin
          int previous = phase_mod(k - 1, cfg_ii);
          if (late[w][k] == 1 && late[w][previous] == 0) begin
            add_once(offsets, previous);
            add_once(offsets, k);
          end
        end
    endfunction

    // Every slot after the start: one a period, with the address of the slot before or the next
    // one. The address holds after a slot that a command took or in which a tile rewrote, and it
    // moves on after a slot with neither, unless a command was on its way then, because a
    // command may cost two slots.
    function automatic void phase_check_slots(longint from, longint to);
      bit taken[longint];
      bit rewrite[longint];
      int extra[$];
      int checked = 0;
      int held = 0;
      foreach (phase_cmds[i]) begin
        extra.push_back(0);
        if (phase_cmds[i].slot >= 0) taken[phase_cmds[i].slot] = 1;
      end
      foreach (phase_plants[i])
        if (phase_plants[i].restored >= 0)
          for (longint c = phase_plants[i].restored - 2; c <= phase_plants[i].restored; c++) rewrite[c] = 1;
      for (int j = 0; j + 1 < slot_cycles.size(); j++) begin
        longint at = slot_cycles[j];
        int step = phase_mod(slot_addrs[j+1] - slot_addrs[j], PHASE_POSITIONS);
        int waiting = -1;
        string where = $sformatf("slot at %0d with scrub address %0d, next slot at %0d with %0d", at, slot_addrs[j],
                                 slot_cycles[j+1], slot_addrs[j+1]);
        if (at < from || slot_cycles[j+1] > to) continue;
        foreach (phase_cmds[i]) if (phase_cmds[i].acted <= at && at <= phase_cmds[i].answer) waiting = i;
        sb.check(slot_cycles[j+1] - at == cfg_ii, $sformatf("%s: one slot a period expected", where));
        sb.check(step <= 1, $sformatf("%s: scrub addresses skipped", where));
        if (taken.exists(at)) sb.check(step == 0, $sformatf("%s: a command took the slot, the address must hold", where));
        else if (rewrite.exists(at)) sb.check(step == 0, $sformatf("%s: a tile rewrote in the slot, the address must hold",
                                                                  where));
        else if (step == 0 && waiting >= 0) extra[waiting]++;
        else sb.check(step == 1, $sformatf("%s: no command or rewrite, the address must move on", where));
        checked++;
        if (step == 0) held++;
      end
      foreach (extra[i]) begin
        sb.check(extra[i] <= 1, $sformatf("%0d slots held for the %s at phase %0d, at most two allowed", extra[i] + 1,
                                          phase_kind(phase_cmds[i].write), phase_cmds[i].offset));
        if (extra[i] > 0)
          $display("the %s at phase %0d held the slot at its S as well as the one it took", phase_kind(phase_cmds[i].write),
                   phase_cmds[i].offset);
      end
      $display("%0d slots in order, %0d of them held", checked, held);
      sb.check(checked > 0, "no maintenance slot seen while running");
    endfunction

    task automatic phase_read_clean(output bit clean, output longint ended);
      byte unsigned status;
      host_read_byte(ADDR_SWAP_STATUS, status);
      clean = status[SWAP_STATUS_CLEAN];
      ended = cycle;
    endtask

    task automatic test_mem_slot_phase();
      bit traffic_stop = 0;
      int critical[$];
      int last_tile = -1;
      bit last_weight;
      int last_step;
      int commands_after;
      int planted_commands = 0;
      int bound_periods;
      int value;
      bit clean;
      longint started;
      longint ended;
      longint lower;
      longint upper;
      longint trace_from;
      longint trace_to;
      byte unsigned bytes[$];
      byte unsigned status;
      bit reached[2][II_MAX];
      int phases[2] = '{0, 0};
      int latency_max[2] = '{-1, -1};

      u_i2c.fast_bus();
      u_i2c.negedge_drive = 1;
      apply_reset(4);
      wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT");
      load_configuration();
      phase_load_shadow();

      // Bus timing, taken in CONFIG
      for (int k = 0; k < MEM_DATA_BYTES / 2; k++) bytes.push_back(8'($urandom));
      @(negedge clk);
      started = cycle;
      host_write(ADDR_MEM_DATA_FIRST, bytes, "staging bytes");
      sb.check(byte_cycles.size() == bytes.size(), $sformatf("%0d data bytes seen in a write of %0d", byte_cycles.size(),
                                                            bytes.size()));
      phase_lead = int'(byte_cycles[PHASE_CMD_BYTES-1] - started);
      @(negedge clk);
      started = cycle;
      phase_read_clean(clean, ended);
      phase_read_len = int'(ended - started);
      sb.check(clean, "SWAP_STATUS: shadow bank not clean after INIT");
      $display("third data byte acts %0d cycles into a write, a register read takes %0d", phase_lead, phase_read_len);

      slot_trace_on = 1;
      arm();
      trace_from = armed_strobe + 2 * cfg_ii;
      fork
        while (!traffic_stop) u_fe.run(1);
        phase_follow_plants();
        begin
          wait_until(slot(4));

          // Every phase of the period, a write and a read at each
          for (int k = 0; k < cfg_ii; k++) phase_pair(k, (7 * k + 3) % TILES, 0, last_tile, last_weight, last_step, "sweep");

          // Where the commands meet a slot, again with the slots in the shadow bank
          phase_critical(critical);
          sb.check(critical.size() > 0, "no phase at which a command stops catching the first slot after it");
          foreach (critical[i]) begin
            int planted = phase_plants.size();
            $display("cycle %0d: phase %0d again, the first slot after S caught at one side and missed at the other", cycle,
                     critical[i]);
            phase_pair(critical[i], (5 * i + 1) % TILES, 1, last_tile, last_weight, last_step, "slot edge");
            sb.check(phase_plants.size() - planted == 2, $sformatf("phase %0d: %0d of two commands had a shadow slot",
                                                                  critical[i], phase_plants.size() - planted));
          end

          // Clean state after the last host write, which is written here so that no command follows it
          begin
            int tile = $urandom_range(0, TILES - 1);
            phase_command(1, tile, 0, phase_fresh_step(tile, 0), $urandom_range(0, cfg_ii - 1), 0, "last");
          end
          commands_after = 0;
          foreach (phase_cmds[i]) if (phase_cmds[i].acted > phase_last_write) commands_after++;
          phase_read_clean(clean, ended);
          sb.check(!clean, $sformatf("shadow bank clean %0d cycles after the last host write", ended - phase_last_write));

          // Errors elsewhere in the shadow bank, planted just after a slot
          begin
            int seen = slot_cycles.size();
            while (slot_cycles.size() == seen) @(negedge clk);
            repeat (SAFE_DISTANCE) @(negedge clk);
          end
          begin
            int positions[$];
            int pointer = slot_addrs[$];
            for (int n = 0; n < PHASE_SAMPLES + PHASE_SAMPLES_WRITTEN; n++) begin
              int tile;
              bit weight;
              int step;
              int position;
              int index;
              bit ok;
              do begin
                if (n < PHASE_SAMPLES) begin
                  tile = $urandom_range(0, TILES - 1);
                  weight = 1'($urandom);
                  step = $urandom_range(0, BANK_DEPTH - 1);
                end else begin
                  phase_cmd_t c;
                  do c = phase_cmds[$urandom_range(0, phase_cmds.size() - 1)]; while (!c.write);
                  tile = c.tile;
                  weight = c.weight;
                  step = c.step;
                end
                position = phase_position(step, weight);
                ok = phase_mod(position - pointer, PHASE_POSITIONS) > PHASE_SPACING;
                foreach (positions[i])
                  if (phase_mod(position - positions[i] + PHASE_SPACING, PHASE_POSITIONS) <= 2 * PHASE_SPACING) ok = 0;
              end while (!ok);
              positions.push_back(position);
              phase_plant(tile, weight, step, -1, index);
              $display("cycle %0d: single error in tile %0d %s word %0d of bank 1 (scrub address %0d)", cycle, tile,
                       phase_memory(weight), step, position);
            end
          end

          lower = phase_last_write + longint'(PHASE_POSITIONS - PHASE_CLEAN_SLACK) * cfg_ii;
          upper = phase_last_write + longint'(SCRUB_PASS + 2 * commands_after + 1) * cfg_ii;
          wait_until(lower - phase_read_len - 2);
          phase_read_clean(clean, ended);
          sb.check(!clean && ended <= lower,
                   $sformatf("shadow bank clean at %0d, %0d periods after the last host write", ended,
                             (ended - phase_last_write) / cfg_ii));
          while (!clean && cycle + phase_read_len + 2 <= upper) phase_read_clean(clean, ended);
          sb.check(clean, $sformatf("shadow bank not clean %0d periods after the last host write, %0d commands after it",
                                    (ended - phase_last_write) / cfg_ii, commands_after));
          $display("cycle %0d: shadow bank clean %0d periods after the last host write (from %0d to %0d)", cycle,
                   (ended - phase_last_write) / cfg_ii, PHASE_POSITIONS, SCRUB_PASS + 2 * commands_after);

          while (phase_plant_open() && cycle < phase_plants[$].limit) @(negedge clk);
          trace_to = cycle;
          host_fetch(ADDR_MEM_STATUS, 1, "MEM_STATUS");
          sb.check(u_i2c.data_buf[0][MEM_STATUS_FIELDS-1:0] == MEM_STATUS_ANSWER[MEM_STATUS_FIELDS-1:0],
                   $sformatf("MEM_STATUS %b after the last read, expected done only", u_i2c.data_buf[0]));
          traffic_stop = 1;
          phase_follow_stop = 1;
        end
      join
      drain();

      // Every planted error within its bounds
      foreach (phase_plants[i]) begin
        phase_plant_t p = phase_plants[i];
        sb.check(p.restored >= 0 && p.restored <= p.limit,
                 $sformatf("error planted at %0d in tile %0d %s word %0d of bank 1 rewritten at %0d, bound %0d", p.planted,
                           p.tile, phase_memory(p.weight), p.step, p.restored, p.limit));
        if (p.due >= 0) planted_commands++;
      end
      phase_check_slots(trace_from, trace_to);

      // Phases reached and times
      foreach (phase_cmds[i]) begin
        reached[phase_cmds[i].write][phase_mod(phase_cmds[i].acted - armed_strobe, cfg_ii)] = 1;
        if (phase_cmds[i].answer - phase_cmds[i].acted + 2 > latency_max[phase_cmds[i].write])
          latency_max[phase_cmds[i].write] = int'(phase_cmds[i].answer - phase_cmds[i].acted + 2);
      end
      for (int w = 0; w < 2; w++) begin
        for (int k = 0; k < cfg_ii; k++) phases[w] += int'(reached[w][k]);
        sb.check(phases[w] == cfg_ii, $sformatf("%0s commands reached %0d of %0d phases", phase_kind(w[0]), phases[w],
                                                cfg_ii));
      end
      $display("%0d commands at %0d phases, longest write %0d and read %0d cycles (bound %0d), %0d planted at their slot",
               phase_cmds.size(), cfg_ii, latency_max[1], latency_max[0], cfg_ii + PHASE_BOUND_EXTRA, planted_commands);

      // Counters, status and both banks
      host_read_counter(ADDR_CNT_ECC_CORRECTED, value);
      sb.check(value == phase_plants.size(), $sformatf("ECC_CORRECTED %0d, expected %0d", value, phase_plants.size()));
      host_read_counter(ADDR_CNT_ECC_UNCORRECTED, value);
      sb.check(value == 0, $sformatf("ECC_UNCORRECTED %0d, expected 0", value));
      host_read_byte(ADDR_STATUS, status);
      sb.check(!status[STATUS_ALARM] && !status[STATUS_REFUSED] && !status[STATUS_STUCK],
               $sformatf("STATUS %b after the commands", status));
      sb.check(alarm === 1'b0, "alarm raised");
      sb.check(sb.ecc_flagged == 0, $sformatf("%0d frames with the ECC flag", sb.ecc_flagged));
      sb.check(tiles_differ(0) == 0, $sformatf("%0d words of bank 0 changed", tiles_differ(0)));
      for (int t = 0; t < TILES; t++)
        for (int w = 0; w < 2; w++)
          for (int s = 0; s < BANK_DEPTH; s++)
            sb.check(bd_read_mem(t, w[0], s, 1) == phase_image[t][w][s],
                     $sformatf("tile %0d %s word %0d of bank 1 holds %h, expected %h", t, phase_memory(w[0]), s,
                               bd_read_mem(t, w[0], s, 1), phase_image[t][w][s]));
    endtask
