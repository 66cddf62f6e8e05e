// HITLESS RELOAD TESTS OF THE ENCODER
// Slots of the bank cases: the start in bank 0, the shadow case and the rollback case
localparam int CASE_START = 0;
localparam int CASE_SHADOW = 1;
localparam int CASE_BACK = 2;
localparam int SWAP_FRAMES = 300;  // frames checked after the swap of the reference network

bit swap_traffic_stop;

// Cases of the plusargs: +swap_start, +swap_shadow and +swap_back with +net_b
function automatic void swap_cases(bit with_back);
  string path;
  if (!$value$plusargs("swap_start=%s", path)) $fatal(1, "FAIL: %s needs +swap_start", test_name);
  read_bank_case(CASE_START, path, net_path);
  if (!$value$plusargs("swap_shadow=%s", path)) $fatal(1, "FAIL: %s needs +swap_shadow", test_name);
  read_bank_case(CASE_SHADOW, path, net_b_path);
  if (with_back) begin
    if (!$value$plusargs("swap_back=%s", path)) $fatal(1, "FAIL: %s needs +swap_back", test_name);
    read_bank_case(CASE_BACK, path, net_path);
  end
  for (int c = 0; c < (with_back ? 3 : 2); c++)
    sb.check(bank_case_bad_codes(c) == 0, $sformatf("%0d words of %s are not codewords", bank_case_bad_codes(c),
                                                    bank_case_path[c]));
  sb.check(bank_case_ii[CASE_START] == cfg_ii && bank_case_ii[CASE_SHADOW] == cfg_ii,
           $sformatf("bank cases at II %0d and %0d, +cfg at II %0d", bank_case_ii[CASE_START], bank_case_ii[CASE_SHADOW],
                     cfg_ii));
  sb.check(bank_case_bank[CASE_START] == 0 && bank_case_bank[CASE_SHADOW] == 1, "start case not in bank 0 or shadow not in bank 1");
  for (int t = 0; t < TILES; t++)
    for (int s = 0; s < STEPS; s++)
      sb.check(bank_case_sched[CASE_START][t][s] == sched_image[t][s] && bank_case_wgt[CASE_START][t][s] == wgt_image[t][s],
               $sformatf("start case differs from +cfg at tile %0d step %0d", t, s));
endfunction

// Start case in bank 0 by backdoor, both networks in the model, RUN set, traffic without end
task automatic swap_bring_up();
  u_i2c.fast_bus();
  u_i2c.negedge_drive = 1;
  swap_active = 0;
  swaps_taken = 0;
  swap_boundary = -1;
  apply_reset(4);
  wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT");
  bd_load_start(CASE_START);
  swap_model(CASE_START, CASE_SHADOW);
  arm();
  swap_traffic_stop = 0;
  fork
    while (!swap_traffic_stop) u_fe.run(1);
  join_none
  wait_until(slot(4));
endtask

task automatic swap_finish();
  swap_traffic_stop = 1;
  wait (u_fe.requested == 0);

  // The block stays in RUN while the last frames leave, so every slot after the last strobe
  // counts in MISSING. The count is read before the first of them.
  check_counter(CNT_MISSING, 0, "MISSING");
  drain();
  check_counter(CNT_LOCKSTEP_ERRORS, 0, "LOCKSTEP_ERRORS");
  check_counter(CNT_ECC_UNCORRECTED, 0, "ECC_UNCORRECTED");
  check_counter(CNT_DROPPED, 0, "DROPPED");
  sb.check(sb.ecc_flagged == 0 && alarm === 1'b0, $sformatf("%0d frames with the ECC flag, alarm %b", sb.ecc_flagged, alarm));
endtask

task automatic wait_frames(int frames);
  int target = sb.accepted + frames;
  while (sb.accepted < target) @(negedge clk);
endtask

// The shadow case loaded while frames flow, a full pass, then the swap and FRAMES frames
task automatic load_and_swap(int slot, int frames, string label);
  bit clean;
  longint acted;

  write_shadow(slot, label);
  wait_shadow_clean(label, clean);
  request_swap(clean, label, acted);
  wait_frames(frames);
endtask

// Figures of the reference network on the kernel of case SLOT
function automatic void check_refnet_figures(int slot, string net);
  int with_padding;
  int nonzero;
  int weighted = 0;
  int base = bank_case_prologue[slot] * bank_case_ii[slot];
  int slots = TILES * LANES * cfg_ii;
  int bank = bank_case_bank[slot];
  net_macs(net, with_padding, nonzero);
  for (int t = 0; t < TILES; t++)
    for (int s = 0; s < cfg_ii - 1; s++) begin
      sched_word_t word = sched_word_t'(bank_case_sched[slot][t][base+s][SCHED_DATA_W-1:0]);
      wgt_data_t weights = wgt_data_t'(bank_case_wgt[slot][t][base+s][WGT_DATA_W-1:0]);
      if (word.mac_en && word.mac_mode != MODE_ZERO)
        for (int lane = 0; lane < LANES; lane++) if (weights.weight[lane] != '0) weighted++;
    end
  sb.check(cfg_ii == 32, $sformatf("the figures are specified at II 32, the case runs at II %0d", cfg_ii));
  sb.check(sb.bank_latency_max[bank] <= LATENCY_LIMIT, $sformatf("bank %0d latency %0d cycles, limit %0d", bank,
                                                                  sb.bank_latency_max[bank], LATENCY_LIMIT));
  sb.check(100 * with_padding >= UTILIZATION_LIMIT * slots,
           $sformatf("%s: %0d network MACs fill less than %0d%% of %0d slots", net, with_padding, UTILIZATION_LIMIT, slots));
  sb.check(weighted >= nonzero, $sformatf("%s: the kernel executes %0d MACs with a non-zero weight, the network has %0d", net,
                                          weighted, nonzero));
  $display("figures of bank %0d: latency %0d cycles, %.1f%% of the slots", bank, sb.bank_latency_max[bank],
           100.0 * with_padding / slots);
endfunction

// REFERENCE NETWORK, W1 TO W2 AND BACK
task automatic test_swap_refnet();
  longint acted;
  byte unsigned status;
  byte unsigned refused;
  byte unsigned count;
  int frames_before;

  swap_cases(1);
  swap_bring_up();
  check_bank_copies(0, CASE_START, 1, "start");

  load_and_swap(CASE_SHADOW, SWAP_FRAMES, "W1 to W2");
  check_bank_copies(1, CASE_SHADOW, 1, "after the swap");
  check_bank_copies(0, CASE_START, 1, "old bank after the swap");
  check_bank_latency(CASE_START);
  check_bank_latency(CASE_SHADOW);
  check_refnet_figures(CASE_START, net_path);
  check_refnet_figures(CASE_SHADOW, net_b_path);

  // A rollback without a new prologue: bank 0 still holds the start case
  read_swap(status, refused, count);
  sb.check(status[SWAP_STATUS_CLEAN], $sformatf("SWAP_STATUS %b, bank 0 not clean before the rollback", status));
  frames_before = sb.bank_packets[1];
  request_swap(status[SWAP_STATUS_CLEAN], "rollback without a prologue", acted);
  wait_frames(20);
  sb.check(sb.bank_packets[1] > frames_before, "no frame of bank 1 after the refused rollback");

  // Rollback with the W2 to W1 prologue in bank 0
  load_and_swap(CASE_BACK, 100, "W2 to W1");
  check_bank_copies(0, CASE_BACK, 1, "after the rollback");
  swap_finish();
  check_bank_latency(CASE_BACK);
  check_bank_latency(CASE_SHADOW);
  read_swap(status, refused, count);
  sb.check(count == 2 && refused == 0 && status[SWAP_STATUS_BANK] == 0,
           $sformatf("after the rollback: SWAP_STATUS %b, SWAP_REFUSED %b, SWAP_COUNT %0d", status, refused, count));
endtask

// One swap with FRAMES frames after it, bank copies and latencies checked
task automatic test_swap_once(int frames);
  swap_cases(0);
  swap_bring_up();
  load_and_swap(CASE_SHADOW, frames, "swap");
  check_bank_copies(1, CASE_SHADOW, 1, "new bank after the swap");
  check_bank_copies(0, CASE_START, 1, "old bank after the swap");
  swap_finish();
  check_bank_latency(CASE_START);
  check_bank_latency(CASE_SHADOW);
endtask

// REFUSALS
// Each refused request leaves every frame to the running bank, which the scoreboard checks
task automatic refuse_case(reg_addr_t addr, int value, string label);
  bit clean;
  longint acted;
  int shadow = 1 - swap_active;
  int old_value;
  case (addr)
    ADDR_EGRESS_PERIODS: old_value = copy_periods[shadow];
    ADDR_EGRESS_STEP: old_value = copy_step[shadow];
    ADDR_PROLOGUE: old_value = copy_prologue[shadow];
    ADDR_SOURCE_ID: old_value = copy_source[shadow];
    default: old_value = copy_kernel[shadow];
  endcase
  write_shadow_register(addr, value, label);
  request_swap(0, {label, ", right after the write"}, acted);
  wait_shadow_clean(label, clean);
  request_swap(clean, label, acted);
  write_shadow_register(addr, old_value, {label, " restored"});
endtask

task automatic test_swap_refused();
  bit clean;
  longint acted;
  longint second;
  logic [7:0] expected;
  byte unsigned status;
  byte unsigned refused;
  byte unsigned count;

  swap_cases(1);
  u_i2c.fast_bus();
  u_i2c.negedge_drive = 1;
  swap_active = 0;
  apply_reset(4);
  wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT");
  bd_load_start(CASE_START);
  swap_model(CASE_START, CASE_SHADOW);
  bd_load_bank_case(CASE_SHADOW);
  host_write_bank_settings(CASE_SHADOW, 0);

  // Not in RUN, and just written. The read-back of the settings can outlast a scrub pass, so
  // the shadow is written once more.
  touch_shadow("KERNEL_ID written again in CONFIG");
  request_swap(0, "request in CONFIG", acted);

  arm();
  swap_traffic_stop = 0;
  fork
    while (!swap_traffic_stop) u_fe.run(1);
  join_none
  wait_until(slot(4));
  touch_shadow("KERNEL_ID written again in RUN");
  request_swap(0, "shadow written in RUN", acted);
  wait_shadow_clean("after KERNEL_ID", clean);

  refuse_case(ADDR_SOURCE_ID, copy_kernel[1], "wrong SOURCE_ID");
  refuse_case(ADDR_PROLOGUE, copy_periods[0] - 1, "PROLOGUE one period short");
  refuse_case(ADDR_PROLOGUE, BANK_DEPTH / cfg_ii, "bank too long");
  refuse_case(ADDR_EGRESS_PERIODS, 0, "egress too early");

  // Restored and not clean, then taken once clean
  request_swap(0, "restored settings, right after the writes", acted);
  wait_shadow_clean("restored settings", clean);
  request_swap(clean, "restored settings", acted);
  wait_frames(50);

  // A second request as soon as the bus allows after a taken one. The reasons follow from where
  // its S falls against the swap in progress; at the bench's bus rate it falls after it.
  write_shadow(CASE_BACK, "rollback case into bank 0");
  wait_shadow_clean("rollback case", clean);
  swap_issue(clean, "first of two requests", acted, expected);
  sb.check(expected == 0, $sformatf("rollback expected refused %b", expected));
  wait (!i2c_request);
  swap_issue(1, "second of two requests", second, expected);
  $display("cycle %0d: second request %0d cycles after the first, the swap is busy until %0d, expected %b", cycle,
           second - acted, swap_boundary + longint'(swap_busy_periods) * cfg_ii - 1, expected);
  wait (!i2c_request);
  wait_until(second + longint'(swap_busy_periods + 2) * cfg_ii);
  check_swap(expected, "second of two requests");
  wait_frames(20);
  swap_finish();
  check_bank_latency(CASE_START);
  check_bank_latency(CASE_SHADOW);
  check_refused(0, "shadow writes in RUN");
endtask

// DOUBLE ERROR IN THE SHADOW BANK
task automatic test_swap_fault();
  localparam int FAULT_TILE = 6;
  bit clean;
  longint acted;
  longint planted;
  longint limit;
  int step = -1;
  int uncorrected;
  logic [MEM_W-1:0] code;
  byte unsigned status;
  byte unsigned value;

  swap_cases(0);
  swap_bring_up();
  write_shadow(CASE_SHADOW, "W2 into bank 1");
  wait_shadow_clean("W2 into bank 1", clean);

  for (int s = BANK_DEPTH - 1; s >= 0 && step < 0; s--) if (bank_case_wgt[CASE_SHADOW][FAULT_TILE][s] != '0) step = s;
  sb.check(step >= 0, $sformatf("tile %0d has no weight word in bank 1", FAULT_TILE));
  if (step < 0) finish_test();
  code = bank_case_wgt[CASE_SHADOW][FAULT_TILE][step];
  uncorrected = bd_counter(CNT_ECC_UNCORRECTED);
  bd_write_mem(FAULT_TILE, 1, step, code ^ bit_flips(2, WGT_DATA_W + WGT_ECC_W), 1);
  planted = cycle;
  limit = planted + longint'(2 * CLEAN_PASS + CLEAN_SLACK) * cfg_ii;
  do host_read_byte(ADDR_SWAP_STATUS, status);
  while (!status[SWAP_STATUS_FAULT] && cycle < limit);
  sb.check(status[SWAP_STATUS_FAULT] && !status[SWAP_STATUS_CLEAN],
           $sformatf("SWAP_STATUS %b %0d periods after a double error in bank 1", status, (cycle - planted) / cfg_ii));
  sb.check(bd_counter(CNT_ECC_UNCORRECTED) > uncorrected, "the double error in bank 1 was not counted");
  host_read_byte(ADDR_FAULT_ADDR, value);
  sb.check(value == 8'(BANK_DEPTH + step), $sformatf("FAULT_ADDR %h, planted in word %h", value, BANK_DEPTH + step));
  host_read_byte(ADDR_FAULT_WHERE, value);
  sb.check(value == 8'((1 << FAULT_WHERE_MEM) | FAULT_TILE),
           $sformatf("FAULT_WHERE %h, planted in the weight memory of tile %0d", value, FAULT_TILE));
  request_swap(0, "double error in the shadow bank", acted);

  // Rewritten over I2C, the record cleared, taken a pass later
  host_write_mem(MEM_KIND_WGT, FAULT_TILE, step, 256'(code) & ((256'(1) << WGT_DATA_W) - 1), WGT_DATA_W, 1);
  shadow_written = cycle;
  host_read_byte(ADDR_SWAP_STATUS, status);
  sb.check(status[SWAP_STATUS_FAULT] && !status[SWAP_STATUS_CLEAN],
           $sformatf("SWAP_STATUS %b after the rewrite, the record must stay until cleared", status));
  host_write_byte(ADDR_SWAP, 8'(1 << SWAP_FAULT_CLR), "SWAP fault clear");
  host_read_byte(ADDR_SWAP_STATUS, status);
  sb.check(!status[SWAP_STATUS_FAULT], $sformatf("SWAP_STATUS %b after the fault clear", status));
  wait_shadow_clean("after the rewrite", clean);
  request_swap(clean, "after the rewrite", acted);
  wait_frames(100);
  swap_traffic_stop = 1;
  wait (u_fe.requested == 0);
  drain();
  check_counter(CNT_LOCKSTEP_ERRORS, 0, "LOCKSTEP_ERRORS");
  sb.check(sb.ecc_flagged == 0 && alarm === 1'b0, $sformatf("%0d frames with the ECC flag, alarm %b", sb.ecc_flagged, alarm));
  check_bank_latency(CASE_START);
  check_bank_latency(CASE_SHADOW);
endtask
