// CONTROL AND RESPONSE FLOP UPSETS
// Flops are found by name in the generated flop list, so these tests follow a regenerated list
// without an edit here.
localparam int CONTROL_UPSET_PERIODS = 2;  // frame periods between two upsets in traffic
localparam int RESPONSE_TILE = 5;
localparam int RESPONSE_OTHER_TILE = 10;

// FLOP SELECTION
function automatic bit name_has(string name, string part);
  for (int i = 0; i + part.len() <= name.len(); i++) if (name.substr(i, i + part.len() - 1) == part) return 1;
  return 0;
endfunction

function automatic bit name_starts(string name, string prefix);
  return name.len() >= prefix.len() && name.substr(0, prefix.len() - 1) == prefix;
endfunction

function automatic string tile_mem_prefix(int tile);
  return $sformatf("u_core.u_array.g_row[%0d].g_col[%0d].u_tile.u_mem.", tile / COLS, tile % COLS);
endfunction

// Every flop of the reset synchronizer, which sits in the top outside the core
function automatic void reset_sync_flops(ref int found[$]);
  found.delete();
  for (int i = 0; i < FLOP_REGS; i++) if (name_starts(flop_name[i], "u_rst")) found.push_back(i);
endfunction

// Done and refused response flops of two tiles and of the array, as single flops or as the
// copies of a response register u_resp
function automatic void response_flops(ref int found[$]);
  found.delete();
  for (int i = 0; i < FLOP_REGS; i++) begin
    string name = flop_name[i];
    bit in_tile = name_starts(name, tile_mem_prefix(RESPONSE_TILE)) || name_starts(name, tile_mem_prefix(RESPONSE_OTHER_TILE));
    bit in_array = name_starts(name, "u_core.u_array.") && !name_has(name, ".g_row[");
    bit response = name_has(name, "done") || name_has(name, "refused") || name_has(name, ".u_resp.");
    if ((in_tile || in_array) && response) found.push_back(i);
  end
endfunction


// CONFIGURATION REGISTERS
`define RP_CTL_COPIES_HOLD(register, value) \
  (`RP_BD_CFG.register.copy0_r == value && `RP_BD_CFG.register.copy1_r == value && \
   `RP_BD_CFG.register.copy2_r == value)

`define RP_CTL_BANK_HOLDS(register, value) \
  (bank == 0 ? `RP_CTL_COPIES_HOLD(g_bank[0].register, value) : `RP_CTL_COPIES_HOLD(g_bank[1].register, value))

// All three copies of every core configuration register, the banked ones in the copy of BANK,
// against the values given
function automatic void check_core_config(logic [7:0] ctrl, int ii, int egress_periods, int egress_step,
                                          link_cfg_t [IN_LINKS-1:0] links, string when, int bank = 0);
  sb.check(`RP_CTL_COPIES_HOLD(u_run, ctrl[CTRL_RUN]) && `RP_CTL_BANK_HOLDS(u_latent_signed, ctrl[CTRL_LATENT_SIGNED]),
           $sformatf("%s: CTRL copies %b %b %b, bit 1 of bank %0d, expected %h", when, `RP_BD_CFG.u_run.o_copy,
                     `RP_BD_CFG.g_bank[0].u_latent_signed.o_copy, `RP_BD_CFG.g_bank[1].u_latent_signed.o_copy, bank,
                     ctrl[CTRL_W-1:0]));
  sb.check(`RP_CTL_COPIES_HOLD(u_ii, ii) && `RP_CTL_BANK_HOLDS(u_egress_periods, egress_periods) &&
           `RP_CTL_BANK_HOLDS(u_egress_step, egress_step),
           $sformatf("%s: II, EGRESS_PERIODS, EGRESS_STEP copies of bank %0d differ from %0d, %0d, %0d", when, bank, ii,
                     egress_periods, egress_step));
  sb.check(`RP_CTL_BANK_HOLDS(u_link_cfg, links), $sformatf("%s: LINK_CFG copies of bank %0d differ from the loaded links",
                                                            when, bank));
  sb.check(`RP_BD_BANK.copy0_r == active_bank && `RP_BD_BANK.copy1_r == active_bank && `RP_BD_BANK.copy2_r == active_bank,
           $sformatf("%s: BANK copies %0d %0d %0d, expected %0d", when, `RP_BD_BANK.copy0_r, `RP_BD_BANK.copy1_r,
                     `RP_BD_BANK.copy2_r, active_bank));
endfunction

function automatic link_cfg_t [IN_LINKS-1:0] reset_links();
  link_cfg_t [IN_LINKS-1:0] links;
  for (int l = 0; l < IN_LINKS; l++) links[l] = '{pair: PAIR_W'(l % PAIRS)};
  return links;
endfunction

// The same registers read over I2C
task automatic read_back_core_config(logic [7:0] ctrl, string when);
  host_fetch(ADDR_CTRL, 1, "CTRL");
  sb.check(u_i2c.data_buf[0] == ctrl, $sformatf("%s: CTRL reads %h, expected %h", when, u_i2c.data_buf[0], ctrl));
  host_fetch(ADDR_II, 3, "datapath registers");
  sb.check(u_i2c.data_buf[0] == cfg_ii && u_i2c.data_buf[1] == cfg_egress_periods && u_i2c.data_buf[2] == cfg_egress_step,
           $sformatf("%s: II, EGRESS_PERIODS, EGRESS_STEP read %0d, %0d, %0d", when, u_i2c.data_buf[0],
                     u_i2c.data_buf[1], u_i2c.data_buf[2]));
  host_fetch(ADDR_LINK_CFG_FIRST, IN_LINKS, "LINK_CFG");
  for (int l = 0; l < IN_LINKS; l++)
    sb.check(u_i2c.data_buf[l] == 8'(cfg_link[l].pair), $sformatf("%s: LINK_CFG %0d reads %h, expected %h", when, l,
                                                                   u_i2c.data_buf[l], cfg_link[l].pair));
endtask

// RESET SYNCHRONIZER UPSETS
// One upset per flop bit, each at a random cycle of its own frame period while frames run.
// The synchronizer is not a triplicated register, so an assertion that compares its chains
// would fire on purpose, and assertions are off for the two cycles after each upset.
task automatic upset_reset_sync(int flops[$], int first_period, output int upsets);
  int period = first_period;
  upsets = 0;
  foreach (flops[i])
    for (int b = 0; b < flop_width[flops[i]]; b++) begin
      wait_until(slot(period) + $urandom_range(1, cfg_ii - 2));
      $display("cycle %0d: upset %s bit %0d in state %0d", cycle, flop_name[flops[i]], b, bd_state());
      $assertoff;
      bd_flip_flop(flops[i], b);
      repeat (2) @(negedge clk);
      $asserton;
      upsets++;
      period += CONTROL_UPSET_PERIODS;
    end
endtask

function automatic int reset_sync_frames(int flops[$]);
  int bits = 0;
  foreach (flops[i]) bits += flop_width[flops[i]];
  return 8 + CONTROL_UPSET_PERIODS * bits + 8;
endfunction

// Hard reset at a negedge: the synchronizer clears at the next edge and the block resets at the
// edge after it
task automatic hard_reset_timing(string when);
  rst_n = 0;
  @(negedge clk);
  sb.check(bd_state() == SEQ_RUN, $sformatf("%s: state %0d one edge after reset asserted, expected RUN", when,
                                            bd_state()));
  @(negedge clk);
  sb.check(bd_state() == SEQ_INIT, $sformatf("%s: state %0d two edges after reset asserted, expected INIT", when,
                                             bd_state()));
  check_core_config(8'(CTRL_RESET), II_RESET, 0, 0, reset_links(), {when, ", block in reset"});
endtask

// TIMED REGISTER WRITE
// One-byte write whose cycle S is returned as soon as the bus shows it, as for CMD
task automatic timed_write(reg_addr_t addr, byte unsigned value, output longint acted);
  wait (!i2c_request);
  command_cycle = -1;
  fork
    host_write_byte(addr, value, $sformatf("register %h", addr));
  join_none
  wait (i2c_request);
  while (command_cycle < 0 && i2c_request) @(negedge clk);
  sb.check(command_cycle > cycle + 2, $sformatf("write of %h: S at %0d, found at %0d", addr, command_cycle, cycle));
  acted = command_cycle;
endtask

// GOLDEN SLOT WITH TABLE ERRORS
// The golden words are planted by backdoor as codewords {check, data} with 9 check bits. The
// expected reads, corrections and counts come from the table bookkeeping of the C model, and
// the background scrub of both tables follows the schedule of the model from the first cycle
// in which the block runs.
localparam int PLANT_EARLY = 0;  // golden error before or during the command transfer, gain error before S
localparam int PLANT_BEFORE_S = 1;
localparam int PLANT_AFTER_S = 2;
localparam int GOLDEN_S_LEAD = 2;  // S of the command, cycles before the golden slot
localparam int GOLDEN_S_LEAD_LATE = 12;  // the same when the error is planted after S
localparam int GOLDEN_PLANT_GAP = 3;  // cycles between a plant and S
localparam int GOLDEN_DONE_SLACK = 16;  // golden frame left the core to its packet or decision seen
localparam int SCRUB_MARGIN = 24;  // cycles kept between a due scrub and a plant or read of its word
// A table write in cycle t enters the word latch in cycle t+1, whose falling edge the backdoor
// samples with the latch still open, so the new word is seen at the falling edge of t+2
localparam int GOLDEN_WRITE_BACK = 2;
localparam int GOLDEN_FIRST_PERIOD = 8;

int golden_cells[CELLS];
logic [15:0] golden_signature;
logic [GOLDEN_CODE_W-1:0] golden_clean[FE_WORDS];
longint golden_run_start;  // first cycle in which the block runs after reset
longint golden_modelled;  // scrubs due up to this cycle are read in the model
int golden_write_cycles;  // one-byte write from its start to its S
int golden_write_tail;  // S of a one-byte write to the end of its transfer
int golden_merged;  // pairs of corrections in one cycle, each pair counted once
int golden_passes;
int golden_fails;
int golden_tests;
bit golden_traffic_stop;
bit golden_traffic_done;

function automatic logic [GOLDEN_DATA_W-1:0] golden_data(int k);
  logic [GOLDEN_DATA_W-1:0] word;
  for (int j = 0; j < FE_CELLS; j++) word[CELL_W*j+:CELL_W] = CELL_W'(golden_cells[FE_CELLS*k+j]);
  return word;
endfunction

// COUNT distinct bits among [first, first + span)
function automatic logic [255:0] table_flips(int count, int first, int span);
  logic [255:0] flips = '0;
  while ($countones(flips) < count) flips[first+$urandom_range(0, span - 1)] = 1'b1;
  return flips;
endfunction

// Whether FLIPS in golden word K touch only check bits or the cells that the gain table masks,
// which leave every latent as it is whatever data reaches the gain stage
function automatic bit masked_golden_flips(int k, logic [GOLDEN_CODE_W-1:0] flips);
  for (int b = 0; b < GOLDEN_DATA_W; b++)
    if (flips[b] && !gain_image[k][GAIN_ENTRY_W*(b/CELL_W)+GAIN_W]) return 0;
  return 1;
endfunction

// Golden read of word K for a command accepted in cycle S and a golden slot at the pins in cycle G
function automatic longint golden_read_cycle(int k, longint s, longint g);
  return k == 0 ? s + 1 : g + k + 1;
endfunction

// SCRUB SCHEDULE
// Scrub n is due in the cycle after running edge 256(n+1), the first running edge being edge 1
function automatic longint scrub_cycle(int n);
  return golden_run_start - 1 + rp_model_scrub_due(n);
endfunction

// First scrub of word K due at cycle FROM or later
function automatic longint next_scrub(int k, longint from);
  int n = 0;
  while (scrub_cycle(n) < from || rp_model_scrub_word(n) != k) n++;
  return scrub_cycle(n);
endfunction

// Whether a scrub of word K falls within SCRUB_MARGIN of [from, to]
function automatic bit scrub_near(int k, longint from, longint to);
  int n = 0;
  while (scrub_cycle(n) <= to + SCRUB_MARGIN) begin
    if (rp_model_scrub_word(n) == k && scrub_cycle(n) >= from - SCRUB_MARGIN) return 1;
    n++;
  end
  return 0;
endfunction

// Scrub reads of both tables due up to cycle T, in the model
function automatic void model_scrubs_until(longint t);
  int n = 0;
  while (scrub_cycle(n) <= t) begin
    if (scrub_cycle(n) > golden_modelled) begin
      void'(rp_model_table_read(TABLE_GAIN, rp_model_scrub_word(n)));
      void'(rp_model_table_read(TABLE_GOLDEN, rp_model_scrub_word(n)));
    end
    n++;
  end
  if (t > golden_modelled) golden_modelled = t;
endfunction

// Storage of both tables against the model's error state
function automatic void check_table_words(int k, logic [GOLDEN_CODE_W-1:0] flips, logic [GAIN_CODE_W-1:0] gain_flips,
                                          string when);
  logic [GOLDEN_CODE_W-1:0] golden = golden_clean[k] ^ (rp_model_table_errors(TABLE_GOLDEN, k) > 0 ? flips : '0);
  logic [GAIN_CODE_W-1:0] gain = gain_image[k] ^ (rp_model_table_errors(TABLE_GAIN, k) > 0 ? gain_flips : '0);
  sb.check(bd_read_golden(k) == golden, $sformatf("%s: golden word %0d holds %h, expected %h", when, k, bd_read_golden(k),
                                                  golden));
  sb.check(bd_read_gain(k) == gain, $sformatf("%s: gain word %0d holds %h, expected %h", when, k, bd_read_gain(k), gain));
endfunction

// ECC and self-test counters over I2C against the model and the tallies
task automatic check_golden_counters(string when);
  host_fetch(ADDR_CNT_ECC_CORRECTED, 4, "ECC counters");
  sb.check(16'(read_word(0)) == 16'(rp_model_table_corrected() - golden_merged),
           $sformatf("%s: ECC_CORRECTED %0d, model %0d less %0d pairs counted once", when, read_word(0),
                     rp_model_table_corrected(), golden_merged));
  sb.check(16'(read_word(2)) == 16'(rp_model_table_uncorrected()),
           $sformatf("%s: ECC_UNCORRECTED %0d, model %0d", when, read_word(2), rp_model_table_uncorrected()));
  $display("%s: ECC_CORRECTED %0d, ECC_UNCORRECTED %0d", when, read_word(0), read_word(2));
  host_fetch(ADDR_CNT_SELFTEST_PASS, 6, "self-test counters");
  sb.check(16'(read_word(0)) == 16'(golden_passes) && 16'(read_word(2)) == 16'(golden_fails) &&
           16'(read_word(4)) == 16'(golden_tests),
           $sformatf("%s: SELFTEST_PASS %0d, SELFTEST_FAIL %0d, DISPLACED %0d, expected %0d, %0d, %0d", when,
                     read_word(0), read_word(2), read_word(4), golden_passes, golden_fails, golden_tests));
endtask

// Block running with the golden frame loaded, SIGNATURE at its clean signature and traffic at full rate
task automatic golden_bring_up();
  longint started;
  longint acted;
  int latents[LATENTS];

  u_i2c.fast_bus();
  u_i2c.negedge_drive = 1;
  apply_reset(4);
  // The first edge that samples the reset high is one cycle ahead, and the block runs two edges later
  golden_run_start = cycle + 3;
  golden_modelled = cycle;
  rp_model_table_reset();
  wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT");
  load_configuration();
  load_golden(golden_cells);
  for (int k = 0; k < FE_WORDS; k++) begin
    golden_clean[k] = GOLDEN_CODE_W'(secded_encode(256'(golden_data(k)), GOLDEN_DATA_W));
    sb.check(bd_read_golden(k) == golden_clean[k], $sformatf("golden word %0d holds %h after the host write, codeword %h",
                                                             k, bd_read_golden(k), golden_clean[k]));
  end
  rp_model_frame(golden_cells, latents);
  golden_signature = 16'(rp_model_signature(latents));
  write_signature(golden_signature);
  $display("golden frame signature %h", golden_signature);

  // Bus time of a one-byte write, from a write of SIGNATURE's low byte with its own value
  @(negedge clk);
  started = cycle;
  timed_write(ADDR_SIGNATURE_LO, golden_signature[7:0], acted);
  golden_write_cycles = int'(acted - started);
  wait (!i2c_request);
  golden_write_tail = int'(cycle - acted);

  golden_bench_setup();
  arm();
  golden_traffic_stop = 0;
  golden_traffic_done = 0;
  fork
    begin
      while (!golden_traffic_stop) u_fe.run(1);
      golden_traffic_done = 1;
    end
  join_none
  wait_until(slot(GOLDEN_FIRST_PERIOD));
endtask

// One self-test with FLIPS planted in golden word K and GAIN_FLIPS in gain word K at WHEN. A
// double error is repaired by backdoor right after the golden frame, unless KEEP is set.
task automatic golden_case(string label, int k, logic [GOLDEN_CODE_W-1:0] flips, logic [GAIN_CODE_W-1:0] gain_flips,
                           int when, bit keep);
  int golden_bits = $countones(flips);
  int gain_bits = $countones(gain_flips);
  int lead = when == PLANT_AFTER_S ? GOLDEN_S_LEAD_LATE : GOLDEN_S_LEAD;
  int period = int'((cycle - armed_strobe) / cfg_ii) + 2;
  int shared = 0;
  int corrected_before = bd_counter(CNT_ECC_CORRECTED);
  int uncorrected_before = bd_counter(CNT_ECC_UNCORRECTED);
  int model_corrected;
  int model_uncorrected;
  int corrected;
  int uncorrected;
  int value;
  longint golden_slot;
  longint target;
  longint start;
  longint golden_plant;
  longint gain_plant;
  longint window_end;
  longint acted;
  longint limit;
  longint golden_fixed = -1;
  longint gain_fixed = -1;
  bit pass;
  bit met = 1;
  string order = "";

  sb.check(when != PLANT_AFTER_S || gain_bits == 0, {label, ": a plant after S is made in the golden word alone"});

  // Golden slot whose plants and reads meet no scrub of word K
  while (1) begin
    golden_slot = slot(period);
    target = golden_slot - lead;
    start = target - golden_write_cycles;
    gain_plant = when == PLANT_AFTER_S ? target + GOLDEN_PLANT_GAP : target - GOLDEN_PLANT_GAP;
    golden_plant = when == PLANT_EARLY ? start : gain_plant;
    window_end = golden_slot + sb.leave_offset + TRIGGER_LAT + GOLDEN_DONE_SLACK;
    // The case waits for the end of the command's transfer before it repairs a double error
    if (window_end < target + golden_write_tail) window_end = target + golden_write_tail;
    // A one-byte write outlasts the 1,024 cycles between two scrubs of a word, so an early plant
    // goes in after the last scrub of word K that the write meets, while the write runs
    if (when == PLANT_EARLY)
      while (scrub_near(k, golden_plant, window_end)) golden_plant = next_scrub(k, golden_plant - SCRUB_MARGIN) + SCRUB_MARGIN + 1;
    if (start > cycle + 2 && (when != PLANT_EARLY || golden_plant < gain_plant - 1) &&
        !scrub_near(k, golden_plant, window_end)) break;
    period++;
  end
  $display("cycle %0d: %s: golden slot at cycle %0d, S aimed at %0d, golden plant at %0d, gain plant at %0d", cycle, label,
           golden_slot, target, golden_plant, gain_plant);

  // PLANTS AND COMMAND
  if (when == PLANT_EARLY && golden_bits > 0)
    fork
      begin
        wait_until(golden_plant);
        model_scrubs_until(cycle);
        bd_write_golden(k, golden_clean[k] ^ flips);
        rp_model_table_plant(TABLE_GOLDEN, k, golden_bits);
      end
    join_none
  wait_until(start);
  command(CMD_SELFTEST, acted);
  sb.check(acted == target, $sformatf("%s: S at cycle %0d, aimed at %0d", label, acted, target));
  sb.golden_free = golden_bits >= 2;
  sb.golden_seen_valid = 0;
  sb.expect_golden(golden_cells, acted, acted + cfg_ii - 1);
  sb.check(cycle < gain_plant, $sformatf("%s: S known at cycle %0d, after the plant cycle %0d", label, cycle, gain_plant));
  wait_until(gain_plant);
  model_scrubs_until(cycle);
  if (when != PLANT_EARLY && golden_bits > 0) bd_write_golden(k, golden_clean[k] ^ flips);
  if (gain_bits > 0) bd_write_gain(k, gain_image[k] ^ gain_flips);
  if (when == PLANT_BEFORE_S && golden_bits > 0) rp_model_table_plant(TABLE_GOLDEN, k, golden_bits);
  if (gain_bits > 0) rp_model_table_plant(TABLE_GAIN, k, gain_bits);
  $display("cycle %0d: %s: golden word %0d flips %h, gain word %0d flips %h", cycle, label, k, flips, k, gain_flips);

  // GOLDEN FRAME
  // A single error is written back in the cycle of its read, so a planted word changes back
  // GOLDEN_WRITE_BACK cycles after that read
  limit = cycle + sb.timeout + 4 * cfg_ii;
  while (sb.golden_armed && cycle < limit) begin
    @(negedge clk);
    if (golden_fixed < 0 && golden_bits == 1 && bd_read_golden(k) == golden_clean[k]) golden_fixed = cycle;
    if (gain_fixed < 0 && gain_bits == 1 && bd_read_gain(k) == gain_image[k]) gain_fixed = cycle;
  end
  sb.check(!sb.golden_armed, $sformatf("%s: no self-test output within %0d cycles of S", label, limit - acted));
  wait (!i2c_request);
  corrected = bd_counter(CNT_ECC_CORRECTED) - corrected_before;
  uncorrected = bd_counter(CNT_ECC_UNCORRECTED) - uncorrected_before;
  if (golden_fixed >= 0)
    order = {order, $sformatf(", golden word back at the negedge of cycle %0d of the slot", golden_fixed - golden_slot)};
  if (gain_fixed >= 0)
    order = {order, $sformatf(", gain word back at the negedge of cycle %0d of the slot", gain_fixed - golden_slot)};

  // A plant at S + GOLDEN_PLANT_GAP comes after the read of word 0 and before those of words 1 to 3
  model_scrubs_until(golden_slot);
  if (when == PLANT_AFTER_S && golden_bits > 0) begin
    met = k != 0;
    if (met) order = {order, ", read after the plant"};
    else order = {order, ", read before the plant"};
    if (met) rp_model_table_plant(TABLE_GOLDEN, k, golden_bits);
  end
  model_corrected = rp_model_table_corrected();
  model_uncorrected = rp_model_table_uncorrected();
  pass = rp_model_golden_reads() == 1;
  if (!met) rp_model_table_plant(TABLE_GOLDEN, k, golden_bits);
  model_corrected = rp_model_table_corrected() - model_corrected;
  model_uncorrected = rp_model_table_uncorrected() - model_uncorrected;
  // Golden write-back in the cycle of its read
  if (golden_bits == 1 && met) begin
    longint expected = golden_read_cycle(k, acted, golden_slot) + GOLDEN_WRITE_BACK;
    sb.check(golden_fixed == expected, $sformatf("%s: golden word %0d written back at cycle %0d, expected %0d", label, k,
                                                 golden_fixed, expected));
  end

  // Two corrections in one cycle count once
  if (golden_fixed >= 0 && golden_fixed == gain_fixed) shared = 1;
  $display("cycle %0d: %s: %0d corrections and %0d uncorrectable reads counted, model %0d and %0d%s", cycle, label,
           corrected, uncorrected, model_corrected, model_uncorrected, order);
  sb.check(corrected == model_corrected - shared,
           $sformatf("%s: ECC_CORRECTED counted %0d, model %0d with %0d pair of reads in one cycle", label, corrected,
                     model_corrected, shared));
  sb.check(uncorrected == model_uncorrected, $sformatf("%s: ECC_UNCORRECTED counted %0d, model %0d", label, uncorrected,
                                                       model_uncorrected));
  golden_merged += shared;

  // Single errors are written back, a double error keeps its word
  check_table_words(k, flips, gain_flips, $sformatf("%s, after the golden frame", label));
  if (golden_bits == 2 && !keep) begin
    sb.check(cycle <= window_end, $sformatf("%s: golden frame done at cycle %0d, after %0d", label, cycle, window_end));
    bd_write_golden(k, golden_clean[k]);
    rp_model_table_plant(TABLE_GOLDEN, k, 0);
  end

  // An error planted after the read of its word stays until the next scrub of that word
  if (!met) begin
    int model_before = rp_model_table_corrected();
    int counted;
    longint due = next_scrub(k, cycle);
    longint scrubbed = -1;

    while (cycle < due + SCRUB_MARGIN) begin
      @(negedge clk);
      if (scrubbed < 0 && bd_read_golden(k) == golden_clean[k]) scrubbed = cycle;
    end
    sb.check(scrubbed == due + GOLDEN_WRITE_BACK,
             $sformatf("%s: golden word %0d written back at cycle %0d, scrub due at %0d", label, k, scrubbed, due));
    model_scrubs_until(cycle);
    check_table_words(k, flips, gain_flips, $sformatf("%s, after the next scrub", label));
    counted = bd_counter(CNT_ECC_CORRECTED) - corrected_before - corrected;
    sb.check(counted == rp_model_table_corrected() - model_before,
             $sformatf("%s: the next scrub counted %0d corrections, model %0d", label, counted,
                       rp_model_table_corrected() - model_before));
    $display("cycle %0d: %s: the next scrub of word %0d counted %0d corrections", cycle, label, k, counted);
  end

  // RESULT
  golden_tests++;
  if (pass) golden_passes++;
  else golden_fails++;
  repeat (cfg_ii) @(negedge clk);
  check_selftest_status(pass, {label, ": "});
  host_read_counter(ADDR_SIGNATURE_SEEN_LO, value);
  if (!sb.golden_free) sb.check(value == golden_signature, $sformatf("%s: SIGNATURE_SEEN %h, model %h", label, value,
                                                                     golden_signature));
  else if (sb.golden_seen_valid) begin
    int seen[LATENTS];
    foreach (seen[n]) seen[n] = int'(sb.golden_seen[n]);
    sb.check(value == rp_model_signature(seen), $sformatf("%s: SIGNATURE_SEEN %h, signature of the packet's latents %h",
                                                          label, value, rp_model_signature(seen)));
  end else $display("%s: SIGNATURE_SEEN not compared, no latents of the golden frame leave this variant", label);
  // The data that an uncorrectable word gives is not specified, so the signature is only shown
  if (sb.golden_free) begin
    string where = masked_golden_flips(k, flips) ? "in check bits or masked cells only" : "in unmasked cells";
    $display("%s: SIGNATURE_SEEN %h, clean signature %h, errors %s", label, value, golden_signature, where);
  end
  sb.golden_free = 0;

  // A kept double error is counted again by every scrub of its word, so the counters are read later
  if (!(golden_bits == 2 && keep)) check_golden_counters(label);
endtask

// One host command to word K of a table, given as a one-byte write of MEM_CMD away from any scrub of K
task automatic golden_mem_command(logic [1:0] kind, int k, int cmd_bit, output longint acted);
  byte unsigned bytes[$];

  bytes = '{{kind, 4'd0}, 8'(k)};
  host_write(ADDR_MEM_TARGET, bytes, "memory target");
  // S keeps clear of a scrub of word K. A one-byte write outlasts the time between two such
  // scrubs, and the model takes those before S.
  while (scrub_near(k, cycle + golden_write_cycles, cycle + golden_write_cycles)) @(negedge clk);
  @(negedge clk);
  timed_write(ADDR_MEM_CMD, 8'(1 << cmd_bit), acted);
  wait (!i2c_request);
endtask

// Host read of word K in CONFIG against the model: MEM_STATUS, the corrected data and the word left
task automatic golden_host_read(int which, int k, logic [GOLDEN_CODE_W-1:0] flips, string when);
  logic [1:0] kind = which == TABLE_GOLDEN ? MEM_KIND_GOLDEN : MEM_KIND_GAIN;
  int width = which == TABLE_GOLDEN ? GOLDEN_DATA_W : GAIN_WORD_W;
  int bytes = (width + 7) / 8;
  logic [GOLDEN_DATA_W-1:0] data = '0;
  logic [GOLDEN_DATA_W-1:0] expected = which == TABLE_GOLDEN ? golden_data(k) : GOLDEN_DATA_W'(gain_image[k][GAIN_WORD_W-1:0]);
  string name = which == TABLE_GOLDEN ? "golden" : "gain";
  string what = $sformatf("%s: host read of %s word %0d", when, name, k);
  longint acted;
  int outcome;
  byte unsigned status;

  golden_mem_command(kind, k, MEM_CMD_READ, acted);
  model_scrubs_until(acted - 1);
  outcome = rp_model_table_read(which, k);
  host_read_byte(ADDR_MEM_STATUS, status);
  sb.check(status[MEM_STATUS_DONE] && !status[MEM_STATUS_REFUSED] && !status[MEM_STATUS_BUSY] &&
           status[MEM_STATUS_CE] == (outcome == READ_CORRECTED) && status[MEM_STATUS_UE] == (outcome == READ_UNCORRECTABLE),
           $sformatf("%s: MEM_STATUS %b, model outcome %0d", what, status, outcome));
  host_fetch(ADDR_MEM_DATA_FIRST, bytes, "staging bytes");
  for (int b = 0; b < bytes; b++) data[8*b+:8] = u_i2c.data_buf[b];
  if (outcome != READ_UNCORRECTABLE)
    sb.check(data == expected, $sformatf("%s: staging data %h, expected %h", what, data, expected));
  if (which == TABLE_GOLDEN)
    sb.check(bd_read_golden(k) == (golden_clean[k] ^ (rp_model_table_errors(which, k) > 0 ? flips : '0)),
             $sformatf("%s: word holds %h after the read", what, bd_read_golden(k)));
  else
    sb.check(bd_read_gain(k) == gain_image[k], $sformatf("%s: word holds %h after the read", what, bd_read_gain(k)));
  $display("cycle %0d: %s: MEM_STATUS %b", cycle, what, status);
endtask

// Host write of golden word K with its clean data in CONFIG
task automatic golden_host_write(int k, string when);
  byte unsigned bytes[$];
  byte unsigned status;
  longint acted;

  for (int b = 0; b < (GOLDEN_DATA_W + 7) / 8; b++) bytes.push_back(golden_data(k)[8*b+:8]);
  host_write(ADDR_MEM_DATA_FIRST, bytes, "staging bytes");
  golden_mem_command(MEM_KIND_GOLDEN, k, MEM_CMD_WRITE, acted);
  model_scrubs_until(acted - 1);
  rp_model_table_plant(TABLE_GOLDEN, k, 0);
  host_read_byte(ADDR_MEM_STATUS, status);
  sb.check(status[MEM_STATUS_DONE] && !status[MEM_STATUS_REFUSED] && !status[MEM_STATUS_CE] && !status[MEM_STATUS_UE],
           $sformatf("%s: host write of golden word %0d: MEM_STATUS %b", when, k, status));
  sb.check(bd_read_golden(k) == golden_clean[k], $sformatf("%s: golden word %0d holds %h after the host write, codeword %h",
                                                           when, k, bd_read_golden(k), golden_clean[k]));
endtask

// Frame-path counters and the alarm in traffic, then CONFIG, where the words of the cases are read
// back by the host; a word still uncorrectable is written again and read once more
task automatic golden_finish(int words[$], logic [GOLDEN_CODE_W-1:0] flips[$]);
  byte unsigned status;

  host_fetch(ADDR_CNT_MISSING, 6, "frame-path counters");
  sb.check(u_i2c.data_buf[0] == 0 && u_i2c.data_buf[1] == 0 && u_i2c.data_buf[2] == 0 && u_i2c.data_buf[3] == 0 &&
           u_i2c.data_buf[4] == 0 && u_i2c.data_buf[5] == 0,
           $sformatf("MISSING, DROPPED, TAG_ERRORS read %h %h %h %h %h %h, expected 0", u_i2c.data_buf[0], u_i2c.data_buf[1],
                     u_i2c.data_buf[2], u_i2c.data_buf[3], u_i2c.data_buf[4], u_i2c.data_buf[5]));
  host_read_byte(ADDR_STATUS, status);
  sb.check(status[STATUS_STATE_LSB+:STATUS_STATE_W] == SEQ_RUN && !status[STATUS_ALARM] && !status[STATUS_SELFTEST_REFUSED],
           $sformatf("STATUS %b after the self-tests", status));
  sb.check(alarm === 1'b0, "alarm raised by the table errors");

  golden_traffic_stop = 1;
  wait (golden_traffic_done);
  golden_bench_drain();
  host_write_byte(ADDR_CTRL, ctrl_signed, "CTRL with RUN clear");
  wait_state(SEQ_CONFIG, 4 * cfg_ii + 64, "stop after the self-tests");

  foreach (words[i]) begin
    string when = $sformatf("CONFIG, word %0d", words[i]);
    golden_host_read(TABLE_GAIN, words[i], '0, when);
    golden_host_read(TABLE_GOLDEN, words[i], flips[i], when);
    if (rp_model_table_errors(TABLE_GOLDEN, words[i]) > 0) begin
      golden_host_write(words[i], when);
      golden_host_read(TABLE_GOLDEN, words[i], flips[i], {when, ", written again"});
    end
  end
  check_golden_counters("CONFIG");
  sb.check(alarm === 1'b0, "alarm raised by the table errors");
  $display("%0d self-tests, %0d passed; %0d pairs of corrections in one cycle, each counted once", golden_tests,
           golden_passes, golden_merged);
endtask

// Single errors in a golden word and in the gain word it meets, for word 0 and one later word,
// each followed by a clean self-test, and a single golden error planted after S in word 0 and
// in the later word
task automatic test_selftest_golden_ecc();
  int later = $urandom_range(1, FE_WORDS - 1);
  logic [GOLDEN_CODE_W-1:0] first = GOLDEN_CODE_W'(table_flips(1, 0, GOLDEN_CODE_W));
  logic [GOLDEN_CODE_W-1:0] second = GOLDEN_CODE_W'(table_flips(1, 0, GOLDEN_CODE_W));
  logic [GOLDEN_CODE_W-1:0] late = GOLDEN_CODE_W'(table_flips(1, 0, GOLDEN_CODE_W));
  logic [GOLDEN_CODE_W-1:0] late_later = GOLDEN_CODE_W'(table_flips(1, 0, GOLDEN_CODE_W));
  int words[$];
  logic [GOLDEN_CODE_W-1:0] flips[$];

  golden_bring_up();
  golden_case("word 0, golden error before the command", 0, first, GAIN_CODE_W'(table_flips(1, 0, GAIN_CODE_W)),
              PLANT_EARLY, 0);
  golden_case("clean after word 0", 0, '0, '0, PLANT_BEFORE_S, 0);
  golden_case($sformatf("word %0d before S", later), later, second, GAIN_CODE_W'(table_flips(1, 0, GAIN_CODE_W)),
              PLANT_BEFORE_S, 0);
  golden_case($sformatf("clean after word %0d", later), later, '0, '0, PLANT_BEFORE_S, 0);
  golden_case("word 0 after S", 0, late, '0, PLANT_AFTER_S, 0);
  golden_case($sformatf("word %0d after S", later), later, late_later, '0, PLANT_AFTER_S, 0);
  words = '{0, later};
  flips = '{late, second};
  golden_finish(words, flips);
endtask

// First masked cell of input word K in the loaded gain table, or -1
function automatic int masked_cell(int k);
  for (int j = 0; j < FE_CELLS; j++) if (gain_image[k][GAIN_ENTRY_W*j+GAIN_W]) return j;
  return -1;
endfunction

// Double errors in golden word 0 (two check bits, repaired after the frame) and in a later word
// (kept and found again by scrub and by the host). The two data bits of the later word are in a
// masked cell, so that uncorrected data passed on would still give the clean latents and the
// failure would come from the uncorrectable read alone.
task automatic test_selftest_golden_double();
  int later = $urandom_range(1, FE_WORDS - 1);
  int masked;
  logic [GOLDEN_CODE_W-1:0] check_bits = GOLDEN_CODE_W'(table_flips(2, GOLDEN_DATA_W, GOLDEN_CODE_W - GOLDEN_DATA_W));
  logic [GOLDEN_CODE_W-1:0] data_bits;
  int words[$];
  logic [GOLDEN_CODE_W-1:0] flips[$];

  for (int i = 0; i < FE_WORDS - 1 && masked_cell(later) < 0; i++) later = later % (FE_WORDS - 1) + 1;
  masked = masked_cell(later);
  sb.check(masked >= 0, "no masked cell in gain words 1 to 3");
  if (masked < 0) finish_test();
  data_bits = GOLDEN_CODE_W'(table_flips(2, CELL_W * masked, CELL_W));
  $display("double error in cell %0d of word %0d, masked in the gain table", masked, later);

  golden_bring_up();
  golden_case("double error in word 0 before the command", 0, check_bits, '0, PLANT_EARLY, 0);
  golden_case("clean after word 0", 0, '0, '0, PLANT_BEFORE_S, 0);
  golden_case($sformatf("double error in word %0d before S", later), later, data_bits, '0, PLANT_BEFORE_S, 1);
  words = '{0, later};
  flips = '{check_bits, data_bits};
  golden_finish(words, flips);
endtask
