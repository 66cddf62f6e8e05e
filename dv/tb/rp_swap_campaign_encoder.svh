// FULL UPSET CAMPAIGN ACROSS SWAPS, ENCODER
task automatic swap_campaign_sram(bit double_error, ref longint sram_hit[string]);
  swap_tile_upset(double_error, sram_hit);
endtask

// Swap registers against the bench, read again once after a datapath upset
task automatic read_swap_checked(logic [7:0] expected, string label, output byte unsigned status);
  byte unsigned refused;
  byte unsigned count;
  bit ok;
  longint started;

  for (int attempt = 0; attempt < 2; attempt++) begin
    started = cycle;
    read_swap(status, refused, count);
    ok = refused == expected && count == 8'(swaps_taken) && !status[SWAP_STATUS_PENDING] &&
         !status[SWAP_STATUS_IN_PROGRESS] && status[SWAP_STATUS_BANK] == swap_active[0];
    if (ok || !datapath_upset_since(started)) break;
    $display("cycle %0d: %s: swap registers read again after a datapath upset", cycle, label);
  end
  sb.check(ok, $sformatf("%s: SWAP_STATUS %b, SWAP_REFUSED %b, SWAP_COUNT %0d; expected refused %b, count %0d, bank %0d",
                         label, status, refused, count, expected, swaps_taken, swap_active));
endtask

// A taken write to the shadow KERNEL_ID and a fault clear start its clean pass again
task automatic recover_shadow(string label);
  int shadow = 1 - swap_active;
  host_write_byte(ADDR_HOST_BANK, 8'(shadow), "HOST_BANK");
  host_write_byte(ADDR_KERNEL_ID, 8'(copy_kernel[shadow]), "KERNEL_ID again");
  note_host_write(shadow);
  host_write_byte(ADDR_SWAP, 8'(1 << SWAP_FAULT_CLR), "SWAP fault clear");
  recoveries++;
  $display("cycle %0d: %s: bank %0d written again to start its clean pass", cycle, label, shadow);
endtask

// One request every SWAP_EVERY frames up to the last one whose swap ends before STOP
task automatic swap_requests_encoder(longint stop);
  logic [7:0] expected = '0;
  longint next = slot(SWAP_EVERY);
  int longest = bank_case_prologue[CASE_START] > bank_case_prologue[CASE_SHADOW] ? bank_case_prologue[CASE_START] :
                bank_case_prologue[CASE_SHADOW];

  while (next + longint'(longest + 4) * cfg_ii + 4000 < stop) begin
    int shadow;
    int known;
    byte unsigned status;
    string label;

    wait_until(next);
    next += longint'(SWAP_EVERY) * cfg_ii;

    // A request held back by a double error in the shadow bank moves the ones after it
    wait (!exec_double_live && scrub_bank != 1 - swap_active);
    swap_in_flight = 1;
    shadow = 1 - swap_active;
    label = $sformatf("request %0d into bank %0d", swap_requests + 1, shadow);
    read_swap_checked(expected, label, status);
    known = expected_clean(shadow);
    sb.check(known < 0 || status[SWAP_STATUS_CLEAN] == known[0],
             $sformatf("%s: SWAP_STATUS %b, bank %0d expected %s", label, status, shadow, known == 1 ? "clean" : "not clean"));

    // A pass that may end during the request could flip the reasons, so only a bank that reads
    // clean already is requested then
    if (clean_unsettled(shadow) && !status[SWAP_STATUS_CLEAN] && !bank_dirty[shadow])
      $display("cycle %0d: %s: left out, the clean pass of bank %0d may end", cycle, label, shadow);
    else if (needs_recovery(shadow, status[SWAP_STATUS_CLEAN])) recover_shadow(label);
    else begin
      longint acted;
      swap_issue(status[SWAP_STATUS_CLEAN], label, acted, expected);
      swap_requests++;
      if (expected == '0) history_book(swap_boundary, swap_active);
      else swap_refusals++;
      wait (!i2c_request);
    end
    swap_in_flight = 0;
    if (next < cycle + longint'(longest + 4) * cfg_ii) next = cycle + longint'(longest + 4) * cfg_ii;
  end
endtask

// W1 in bank 0 and W2 in bank 1, each with its prologue from the other kernel, both loaded by
// backdoor, so both are clean from INIT. Swaps every SWAP_EVERY frames under the full campaign.
task automatic test_swap_upset_full();
  string path;
  longint stop;

  if (!$value$plusargs("swap_start=%s", path)) $fatal(1, "FAIL: %s needs +swap_start", test_name);
  read_bank_case(CASE_START, path, net_path);
  if (!$value$plusargs("swap_shadow=%s", path)) $fatal(1, "FAIL: %s needs +swap_shadow", test_name);
  read_bank_case(CASE_SHADOW, path, net_b_path);
  for (int c = 0; c < 2; c++)
    sb.check(bank_case_bad_codes(c) == 0, $sformatf("%0d words of %s are not codewords", bank_case_bad_codes(c),
                                                    bank_case_path[c]));
  sb.check(bank_case_bank[CASE_START] == 0 && bank_case_bank[CASE_SHADOW] == 1 && bank_case_ii[CASE_START] == cfg_ii &&
           bank_case_ii[CASE_SHADOW] == cfg_ii, "bank cases not in banks 0 and 1 at the II of +cfg");
  sb.check(bank_case_source[CASE_START] == bank_case_kernel[CASE_SHADOW] &&
           bank_case_source[CASE_SHADOW] == bank_case_kernel[CASE_START],
           "the prologue of each bank case is not built from the other kernel");
  sb.check(FLOP_CLASS_BITS[FLOP_CLASS_CONTROL] > 0 && FLOP_CLASS_BITS[FLOP_CLASS_CONFIG] > 0 &&
           FLOP_CLASS_BITS[FLOP_CLASS_DATAPATH] > 0, "a flop class of the list is empty");

  // Both banks by backdoor
  u_i2c.fast_bus();
  u_i2c.negedge_drive = 1;
  swap_active = 0;
  swaps_taken = 0;
  swap_boundary = -1;
  apply_reset(4);
  wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT");
  bd_load_start(CASE_START);
  bd_load_bank_case(CASE_SHADOW);
  bd_write_datapath(cfg_ii, bank_case_periods[CASE_SHADOW], bank_case_step[CASE_SHADOW], 1);
  bd_write_links(bank_case_links[CASE_SHADOW], 1);
  bd_write_ctrl(case_ctrl(CASE_SHADOW, 0), 1);
  bd_write_bank_program(1, bank_case_prologue[CASE_SHADOW], bank_case_kernel[CASE_SHADOW], bank_case_source[CASE_SHADOW]);
  note_copies(CASE_SHADOW);
  @(negedge clk);
  sb.check(bank_case_differ(CASE_START) == 0 && bank_case_differ(CASE_SHADOW) == 0, "a bank differs from its case");
  swap_model(CASE_START, CASE_SHADOW);
  history_prologue[0] = bank_case_prologue[CASE_START];
  history_prologue[1] = bank_case_prologue[CASE_SHADOW];
  ctrl_signed = case_ctrl(CASE_START, 0);
  arm();
  history_start(0);

  // Traffic, upsets and requests
  stop = cycle + UPSET_CYCLES;
  fork
    u_fe.run(UPSET_CYCLES / cfg_ii);
    swap_campaign_run(stop, sb.timeout + 4 * cfg_ii);
    swap_requests_encoder(stop);
  join
  wait (scrub_busy == 0);
  drain();

  campaign_report();
  for (int c = 0; c < CAMPAIGN_CLASSES; c++) $display("upsets: %0d %s", campaign_count[c], campaign_label[c]);
  $display("frames: %0d packets, %0d with the ECC flag, %0d corrupted by datapath upsets", sb.packets, sb.ecc_flagged,
           sb.corrupted);
  for (int b = 0; b < MEM_BANKS; b++) $display("bank %0d: %0d packets", b, sb.bank_packets[b]);
  swap_campaign_report();
  sb.check(swaps_taken > 0, "no swap taken in the campaign");
endtask
