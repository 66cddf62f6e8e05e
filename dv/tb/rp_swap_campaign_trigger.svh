// FULL UPSET CAMPAIGN ACROSS SWAPS, TRIGGER
task automatic swap_campaign_sram(bit double_error, ref longint sram_hit[string]);
  int tile_bits = TILES * MEM_DEPTH * TILE_WORD_BITS;
  int raw_bits = RAW_DEPTH * RAW_ROW_W;
  if ($urandom_range(0, tile_bits + raw_bits - 1) < raw_bits) raw_upset(double_error, raw_hit);
  else swap_tile_upset(double_error, sram_hit);
endtask

// Latents of every frame by its bank, and the decision settings of the oldest undecided frame.
// Scores, trigger bits and flags are left to the trigger scoreboard, which ties a wrong output
// to a datapath upset; the checks of reload_checker would not.
task automatic swap_campaign_checker();
  while (reload_checking) begin
    @(negedge clk);
    #1;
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
      reload_decisions[bank]++;
    end
    if (sb.pending.size() > 0 && bank_of_slot(sb.pending[0].strobe) != reload_decide_bank)
      reload_decide_with(bank_of_slot(sb.pending[0].strobe));
  end
endtask

task automatic read_swap_trigger(logic [7:0] expected, int taken, int active, string label, output byte unsigned status);
  byte unsigned refused;
  byte unsigned count;
  bit ok;
  longint started;

  for (int attempt = 0; attempt < 2; attempt++) begin
    started = cycle;
    reload_read_swap(status, refused, count);
    ok = refused == expected && count == 8'(taken) && !status[SWAP_STATUS_PENDING] && !status[SWAP_STATUS_IN_PROGRESS] &&
         status[SWAP_STATUS_BANK] == active[0];
    if (ok || !datapath_upset_since(started)) break;
    $display("cycle %0d: %s: swap registers read again after a datapath upset", cycle, label);
  end
  sb.check(ok, $sformatf("%s: SWAP_STATUS %b, SWAP_REFUSED %b, SWAP_COUNT %0d; expected refused %b, count %0d, bank %0d",
                         label, status, refused, count, expected, taken, active));
endtask

// Both images are valid pairs, so a request in RUN is refused only for a shadow bank that is not
// clean or for a swap in progress, which the spacing of the requests rules out
task automatic swap_requests_trigger(longint stop, output int taken);
  logic [7:0] expected = '0;
  int active = 0;
  longint next = slot(SWAP_EVERY);
  int longest = reload_prologue[0] > reload_prologue[1] ? reload_prologue[0] : reload_prologue[1];

  taken = 0;
  while (next + longint'(longest + 4) * cfg_ii + 4000 < stop) begin
    int shadow;
    int known;
    byte unsigned status;
    string label;

    wait_until(next);
    next += longint'(SWAP_EVERY) * cfg_ii;

    // A request held back by a double error in the shadow bank moves the ones after it
    wait (!exec_double_live && scrub_bank != 1 - active);
    swap_in_flight = 1;
    shadow = 1 - active;
    label = $sformatf("request %0d into bank %0d", swap_requests + 1, shadow);
    read_swap_trigger(expected, taken, active, label, status);
    known = expected_clean(shadow);
    sb.check(known < 0 || status[SWAP_STATUS_CLEAN] == known[0],
             $sformatf("%s: SWAP_STATUS %b, bank %0d expected %s", label, status, shadow, known == 1 ? "clean" : "not clean"));

    // A pass that may end during the request could flip the reasons, so only a bank that reads
    // clean already is requested then
    if (clean_unsettled(shadow) && !status[SWAP_STATUS_CLEAN] && !bank_dirty[shadow])
      $display("cycle %0d: %s: left out, the clean pass of bank %0d may end", cycle, label, shadow);
    else if (needs_recovery(shadow, status[SWAP_STATUS_CLEAN])) begin
      host_write_byte(ADDR_HOST_BANK, 8'(shadow), "HOST_BANK");
      host_write_byte(ADDR_KERNEL_ID, 8'(reload_kernel[shadow]), "KERNEL_ID again");
      note_host_write(shadow);
      host_write_byte(ADDR_SWAP, 8'(1 << SWAP_FAULT_CLR), "SWAP fault clear");
      recoveries++;
      $display("cycle %0d: %s: bank %0d written again to start its clean pass", cycle, label, shadow);
    end else begin
      longint acted;
      longint boundary;
      reload_request(acted);
      swap_requests++;
      expected = '0;
      expected[SWAP_REFUSED_NOT_RUN] = bd_state() != SEQ_RUN;
      expected[SWAP_REFUSED_NOT_CLEAN] = !status[SWAP_STATUS_CLEAN];
      if (expected == '0) begin
        boundary = armed_strobe;
        while (boundary < acted) boundary += cfg_ii;
        reload_boundary.push_back(boundary);
        reload_to.push_back(shadow);
        history_book(boundary, shadow);
        active = shadow;
        active_bank = shadow;
        taken++;
        $display("cycle %0d: %s: S %0d, boundary slot %0d", cycle, label, acted, boundary);
      end else begin
        swap_refusals++;
        $display("cycle %0d: %s: S %0d, expected refused %b", cycle, label, acted, expected);
      end
      wait (!i2c_request);
    end
    swap_in_flight = 0;
    if (next < cycle + longint'(longest + 4) * cfg_ii) next = cycle + longint'(longest + 4) * cfg_ii;
  end
endtask

// local64_late in bank 0 and dense64 in bank 1, each with its own scorer and a prologue built
// from the other kernel. The tile memories come by backdoor and the scorers over I2C in CONFIG.
task automatic test_swap_upset_full();
  string net_a;
  string cfg_a;
  string net_b;
  string cfg_b;
  longint stop;
  int taken;

  if (!$value$plusargs("reload_net_a=%s", net_a)) net_a = "dv/tests/cases/local64_late.net";
  if (!$value$plusargs("reload_cfg_a=%s", cfg_a)) cfg_a = "dv/tests/cases/trig_swap_late_b0.cfg";
  if (!$value$plusargs("reload_net_b=%s", net_b)) net_b = "dv/tests/cases/dense64.net";
  if (!$value$plusargs("reload_cfg_b=%s", cfg_b)) cfg_b = "dv/tests/cases/trig_swap_dense_b1.cfg";
  sb.check(FLOP_CLASS_BITS[FLOP_CLASS_CONTROL] > 0 && FLOP_CLASS_BITS[FLOP_CLASS_CONFIG] > 0 &&
           FLOP_CLASS_BITS[FLOP_CLASS_DATAPATH] > 0, "a flop class of the list is empty");

  apply_reset(4);
  wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT");
  reload_images(net_a, cfg_a, net_b, cfg_b);
  reload_ctrl[1] = 8'(1 << CTRL_LATENT_SIGNED);
  reload_load_banks();
  u_i2c.fast_bus();
  u_i2c.negedge_drive = 1;
  reload_scorer(1, SWAP_PRESCALE_B, SWAP_PASS_B, 1);
  reload_scorer(0, SWAP_PRESCALE_A, SWAP_PASS_A, 0);
  host_write_byte(ADDR_HOST_BANK, 8'd0, "HOST_BANK");
  reload_wait_clean("bank 1 after its scorer writes");
  // Bank 0 took its scorer writes in CONFIG, where slots are not II apart, so the bench does
  // not time its pass and takes the clean state as read
  bank_maybe_dirty[0] = 1;
  reload_decide_with(0);
  rp_model_trig_reset();
  history_prologue[0] = reload_prologue[0];
  history_prologue[1] = reload_prologue[1];

  arm();
  history_start(0);
  reload_checking = 1;
  reload_decide_bank = 0;
  stop = cycle + UPSET_CYCLES;
  fork
    swap_campaign_checker();
    begin
      fork
        u_fe.run(UPSET_CYCLES / cfg_ii);
        swap_campaign_run(stop, missing_after + 4 * cfg_ii);
        swap_requests_trigger(stop, taken);
      join
      wait (scrub_busy == 0);
      final_checks();
      reload_checking = 0;
    end
  join

  campaign_report();
  for (int c = 0; c < CAMPAIGN_CLASSES; c++)
    $display("upsets: %0d %s%s", campaign_count[c], campaign_label[c],
             c >= CLASS_SRAM_SINGLE ? $sformatf(" (%0d in the raw store)", raw_count[c]) : "");
  $display("raw store: %0d upsets in rows of live frames, %0d packets read with a planted double error", raw_live,
           tsb.doubles_read);
  $display("decisions: %0d, %0d with the ECC flag; packets: %0d; %0d frames corrupted by datapath upsets", tsb.outputs_seen,
           tsb.flag_count[FLAG_ECC], tsb.packets_seen, sb.corrupted);
  for (int b = 0; b < MEM_BANKS; b++) $display("bank %0d: %0d frames", b, reload_decisions[b]);
  swap_campaign_report();
  sb.check(taken > 0, "no swap taken in the campaign");
endtask
