// HITLESS RELOAD
// Shared by both benches. A bank case is a configuration of gen_swap_cases.py: the words of one
// bank and every banked setting, with the kernel and source IDs. The bench keeps what it wrote
// to each bank's copies, so the reasons of a refused swap follow from the specification.

localparam int BANK_CASES = 4;
localparam int HOST_WORDS = 6;  // words of the host tile written over I2C, the rest by backdoor
localparam int CLEAN_SLACK = 16;  // periods around the bounds of a scrub pass

string bank_case_path[BANK_CASES];
string bank_case_net[BANK_CASES];
int bank_case_bank[BANK_CASES];
int bank_case_ii[BANK_CASES];
int bank_case_periods[BANK_CASES];
int bank_case_step[BANK_CASES];
int bank_case_prologue[BANK_CASES];
int bank_case_kernel[BANK_CASES];
int bank_case_source[BANK_CASES];
int bank_case_signed[BANK_CASES];
link_cfg_t [IN_LINKS-1:0] bank_case_links[BANK_CASES];
logic [GAIN_CODE_W-1:0] bank_case_gain[BANK_CASES][FE_WORDS];
logic [MEM_W-1:0] bank_case_sched[BANK_CASES][TILES][BANK_DEPTH];
logic [MEM_W-1:0] bank_case_wgt[BANK_CASES][TILES][BANK_DEPTH];

// Copies of the banked settings as last written, and what is known of the block
int copy_periods[2];
int copy_step[2];
int copy_prologue[2];
int copy_kernel[2];
int copy_source[2];
int copy_signed[2];
int swap_active;  // active bank
int swaps_taken;
longint swap_boundary = -1;  // first slot of the last taken swap
int swap_busy_periods;  // PROLOGUE + 2 of the last taken swap
longint shadow_written = -1;  // last host write to the shadow bank

// BANK CASE FILE
function automatic void read_bank_case(int slot, string path, string net);
  int fd;
  string line;
  string key;
  string name;
  int a;
  int b;
  int d;
  logic [MEM_W-1:0] word;
  logic [GAIN_CODE_W-1:0] code;
  int words[$];

  bank_case_path[slot] = path;
  bank_case_net[slot] = net;
  bank_case_bank[slot] = -1;
  bank_case_ii[slot] = -1;
  bank_case_periods[slot] = -1;
  bank_case_step[slot] = -1;
  bank_case_prologue[slot] = -1;
  bank_case_kernel[slot] = -1;
  bank_case_source[slot] = -1;
  bank_case_signed[slot] = -1;
  for (int l = 0; l < IN_LINKS; l++) bank_case_links[slot][l] = '{pair: PAIR_W'(l % PAIRS)};
  for (int t = 0; t < TILES; t++)
    for (int s = 0; s < BANK_DEPTH; s++) begin
      bank_case_sched[slot][t][s] = '0;
      bank_case_wgt[slot][t][s] = '0;
    end

  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "FAIL: cannot open bank case %s", path);
  while ($fgets(line, fd) > 0) begin
    key = "";
    if ($sscanf(line, "%s", key) != 1 || key.substr(0, 0) == "#") continue;
    if (key == "reg") begin
      if ($sscanf(line, "reg %s %d", name, a) != 2) $fatal(1, "FAIL: bad line in %s: %s", path, line);
      case (name)
        "ii": bank_case_ii[slot] = a;
        "egress_periods": bank_case_periods[slot] = a;
        "egress_step": bank_case_step[slot] = a;
        "bank": bank_case_bank[slot] = a;
        "prologue": bank_case_prologue[slot] = a;
        "kernel_id": bank_case_kernel[slot] = a;
        "source_id": bank_case_source[slot] = a;
        "latent_signed": bank_case_signed[slot] = a;
        default: $fatal(1, "FAIL: unknown register %s in %s", name, path);
      endcase
    end else if (key == "link") begin
      if ($sscanf(line, "link %d %d %d", a, b, d) != 3 || a < 0 || a >= IN_LINKS || b < 0 || b >= PAIRS || d != 0)
        $fatal(1, "FAIL: bad line in %s: %s", path, line);
      bank_case_links[slot][a] = '{pair: PAIR_W'(b)};
    end else if (key == "gain") begin
      if ($sscanf(line, "gain %d %h", a, code) != 2 || a < 0 || a >= FE_WORDS) $fatal(1, "FAIL: bad line in %s: %s", path, line);
      bank_case_gain[slot][a] = code;
    end else if (key == "sched" || key == "wgt") begin
      int entry;
      if (bank_case_bank[slot] < 0) $fatal(1, "FAIL: %s gives memory words before reg bank", path);
      if ($sscanf(line, "%s %d %d %h", name, a, b, word) != 4 || a < 0 || a >= TILES) $fatal(1, "FAIL: bad line in %s: %s", path, line);
      entry = b - BANK_DEPTH * bank_case_bank[slot];
      if (entry < 0 || entry >= BANK_DEPTH) $fatal(1, "FAIL: word %0d of %s is outside bank %0d", b, path, bank_case_bank[slot]);
      if (key == "sched") bank_case_sched[slot][a][entry] = word;
      else bank_case_wgt[slot][a][entry] = word;
    end else $fatal(1, "FAIL: unknown key %s in %s", key, path);
  end
  $fclose(fd);

  if (bank_case_ii[slot] < 0 || bank_case_periods[slot] < 0 || bank_case_step[slot] < 0 || bank_case_bank[slot] < 0 ||
      bank_case_prologue[slot] < 0 || bank_case_kernel[slot] < 0 || bank_case_source[slot] < 0 || bank_case_signed[slot] < 0)
    $fatal(1, "FAIL: %s lacks a bank setting", path);
  $display("bank case %s: bank %0d, II %0d, egress %0d/%0d, prologue %0d, kernel %0d, source %0d, signed %0d", path,
           bank_case_bank[slot], bank_case_ii[slot], bank_case_periods[slot], bank_case_step[slot], bank_case_prologue[slot],
           bank_case_kernel[slot], bank_case_source[slot], bank_case_signed[slot]);
endfunction

function automatic int case_egress_time(int slot);
  return bank_case_ii[slot] * bank_case_periods[slot] + bank_case_step[slot];
endfunction

function automatic logic [7:0] case_ctrl(int slot, bit run);
  return {6'd0, bank_case_signed[slot][0], run};
endfunction

// Codewords of every word of the case
function automatic int bank_case_bad_codes(int slot);
  int bad = 0;
  for (int t = 0; t < TILES; t++)
    for (int s = 0; s < BANK_DEPTH; s++) begin
      if (MEM_W'(secded_encode(256'(bank_case_sched[slot][t][s][SCHED_DATA_W-1:0]), SCHED_DATA_W)) != bank_case_sched[slot][t][s])
        bad++;
      if (MEM_W'(secded_encode(256'(bank_case_wgt[slot][t][s][WGT_DATA_W-1:0]), WGT_DATA_W)) != bank_case_wgt[slot][t][s])
        bad++;
    end
  return bad;
endfunction

// Words of the bank of SLOT that differ from the case
function automatic int bank_case_differ(int slot);
  int bad = 0;
  for (int t = 0; t < tile_count; t++)
    for (int s = 0; s < BANK_DEPTH; s++) begin
      if (bd_read_mem(t, 0, s, bank_case_bank[slot]) != bank_case_sched[slot][t][s]) bad++;
      if (bd_read_mem(t, 1, s, bank_case_bank[slot]) != bank_case_wgt[slot][t][s]) bad++;
    end
  return bad;
endfunction

// LOADING
// Every word of the bank by backdoor, zeros included; the words of tile SKIP are zeroed for the host
task automatic bd_load_bank_case(int slot, int skip = -1);
  int bank = bank_case_bank[slot];
  for (int t = 0; t < tile_count; t++)
    for (int s = 0; s < BANK_DEPTH; s++) begin
      bd_write_mem(t, 0, s, t == skip ? '0 : bank_case_sched[slot][t][s], bank);
      bd_write_mem(t, 1, s, t == skip ? '0 : bank_case_wgt[slot][t][s], bank);
    end
endtask

function automatic void note_copies(int slot);
  int bank = bank_case_bank[slot];
  copy_periods[bank] = bank_case_periods[slot];
  copy_step[bank] = bank_case_step[slot];
  copy_prologue[bank] = bank_case_prologue[slot];
  copy_kernel[bank] = bank_case_kernel[slot];
  copy_source[bank] = bank_case_source[slot];
  copy_signed[bank] = bank_case_signed[slot];
endfunction

// The start case into bank 0 in CONFIG, words, settings and gain table by backdoor
task automatic bd_load_start(int slot);
  int bank = bank_case_bank[slot];
  settle_after_init();
  bd_load_bank_case(slot);
  for (int k = 0; k < FE_WORDS; k++) bd_write_gain(k, bank_case_gain[slot][k]);
  bd_write_datapath(bank_case_ii[slot], bank_case_periods[slot], bank_case_step[slot], bank);
  bd_write_links(bank_case_links[slot], bank);
  bd_write_ctrl(case_ctrl(slot, 0), bank);
  bd_write_bank_program(bank, bank_case_prologue[slot], bank_case_kernel[slot], bank_case_source[slot]);
  note_copies(slot);
  swap_active = bank;
  active_bank = bank;
  @(negedge clk);
endtask

// The host tile: its first words of either memory in the prologue and in the kernel, and its
// last words, up to HOST_WORDS in all
function automatic void host_word_list(int slot, int tile, ref int steps[$], ref bit weights[$]);
  int kernel = bank_case_prologue[slot] * bank_case_ii[slot];
  int picks[$];
  steps.delete();
  weights.delete();
  for (int weight = 0; weight < 2; weight++) begin
    int first_prologue = -1;
    int first_kernel = -1;
    int last = -1;
    for (int s = 0; s < BANK_DEPTH; s++) begin
      logic [MEM_W-1:0] code = weight ? bank_case_wgt[slot][tile][s] : bank_case_sched[slot][tile][s];
      if (code == '0) continue;
      if (s < kernel && first_prologue < 0) first_prologue = s;
      if (s >= kernel && first_kernel < 0) first_kernel = s;
      last = s;
    end
    picks = '{first_prologue, first_kernel, last};
    foreach (picks[i])
      if (picks[i] >= 0 && steps.size() < HOST_WORDS) begin
        bit seen = 0;
        foreach (steps[j]) if (steps[j] == picks[i] && weights[j] == weight[0]) seen = 1;
        if (!seen) begin
          steps.push_back(picks[i]);
          weights.push_back(weight[0]);
        end
      end
  end
endfunction

// Tile with the fewest words that has words in both memories
function automatic int host_tile_of(int slot);
  int best = -1;
  int best_words = 0;
  for (int t = 0; t < TILES; t++) begin
    int sched = 0;
    int wgt = 0;
    for (int s = 0; s < BANK_DEPTH; s++) begin
      if (bank_case_sched[slot][t][s] != '0) sched++;
      if (bank_case_wgt[slot][t][s] != '0) wgt++;
    end
    if (sched > 0 && wgt > 0 && (best < 0 || sched + wgt < best_words)) begin
      best = t;
      best_words = sched + wgt;
    end
  end
  return best;
endfunction

// The shadow case written while the array runs: every tile but the host tile by backdoor, then
// the banked settings and some host tile words over I2C, the remaining host tile words by backdoor
task automatic write_shadow(int slot, string label);
  int bank = bank_case_bank[slot];
  int tile = host_tile_of(slot);
  int steps[$];
  bit weights[$];
  logic [255:0] data;

  sb.check(bank != swap_active, $sformatf("%s: case of bank %0d written while bank %0d is active", label, bank, swap_active));
  sb.check(tile >= 0, $sformatf("%s: no tile with words in both memories", label));
  if (tile < 0) return;
  host_word_list(slot, tile, steps, weights);
  bd_load_bank_case(slot, tile);
  for (int s = 0; s < BANK_DEPTH; s++) begin
    bit listed_sched = 0;
    bit listed_wgt = 0;
    foreach (steps[i]) begin
      if (steps[i] == s && !weights[i]) listed_sched = 1;
      if (steps[i] == s && weights[i]) listed_wgt = 1;
    end
    if (!listed_sched) bd_write_mem(tile, 0, s, bank_case_sched[slot][tile][s], bank);
    if (!listed_wgt) bd_write_mem(tile, 1, s, bank_case_wgt[slot][tile][s], bank);
  end

  host_write_bank_settings(slot, 1);
  foreach (steps[i]) begin
    logic [MEM_W-1:0] code = weights[i] ? bank_case_wgt[slot][tile][steps[i]] : bank_case_sched[slot][tile][steps[i]];
    int width = weights[i] ? WGT_DATA_W : SCHED_DATA_W;
    logic [1:0] kind = weights[i] ? MEM_KIND_WGT : MEM_KIND_SCHED;
    host_write_mem(kind, tile, steps[i], 256'(code) & ((256'(1) << width) - 1), width, bank);
    shadow_written = cycle;
  end
  begin
    byte unsigned status;
    host_read_byte(ADDR_SWAP_STATUS, status);
    sb.check(!status[SWAP_STATUS_CLEAN] && !status[SWAP_STATUS_PENDING] && status[SWAP_STATUS_BANK] == swap_active[0],
             $sformatf("%s: SWAP_STATUS %b after the shadow writes", label, status));
  end
  foreach (steps[i]) begin
    int width = weights[i] ? WGT_DATA_W : SCHED_DATA_W;
    logic [MEM_W-1:0] code = weights[i] ? bank_case_wgt[slot][tile][steps[i]] : bank_case_sched[slot][tile][steps[i]];
    host_read_mem(weights[i] ? MEM_KIND_WGT : MEM_KIND_SCHED, tile, steps[i], width, data, bank);
    sb.check(data == (256'(code) & ((256'(1) << width) - 1)) && !mem_status_seen[MEM_STATUS_CE] &&
             !mem_status_seen[MEM_STATUS_UE],
             $sformatf("%s: tile %0d %s word %0d of bank %0d reads back %h, MEM_STATUS %b", label, tile,
                       weights[i] ? "weight" : "schedule", steps[i], bank, data, mem_status_seen));
  end
  sb.check(bank_case_differ(slot) == 0, $sformatf("%s: %0d words of bank %0d differ from %s", label, bank_case_differ(slot),
                                                  bank, bank_case_path[slot]));
  $display("cycle %0d: %s: bank %0d loaded, %0d words of tile %0d over I2C", cycle, label, bank, steps.size(), tile);
endtask

// Banked settings of the case into its bank's copies over I2C, read back; RUN as given
task automatic host_write_bank_settings(int slot, bit run);
  int bank = bank_case_bank[slot];
  byte unsigned bytes[$];

  host_write_byte(ADDR_HOST_BANK, 8'(bank), "HOST_BANK");
  bytes = '{8'(bank_case_periods[slot]), 8'(bank_case_step[slot])};
  host_write(ADDR_EGRESS_PERIODS, bytes, "EGRESS_PERIODS and EGRESS_STEP");
  bytes.delete();
  for (int l = 0; l < IN_LINKS; l++) bytes.push_back(8'(bank_case_links[slot][l].pair));
  host_write(ADDR_LINK_CFG_FIRST, bytes, "LINK_CFG");
  bytes = '{8'(bank_case_prologue[slot]), 8'(bank_case_kernel[slot]), 8'(bank_case_source[slot])};
  host_write(ADDR_PROLOGUE, bytes, "PROLOGUE, KERNEL_ID and SOURCE_ID");
  host_write_byte(ADDR_CTRL, case_ctrl(slot, run), "CTRL");
  shadow_written = cycle;
  note_copies(slot);
  check_bank_copies(bank, slot, run, "written");
  check_refused(0, $sformatf("banked settings of bank %0d written", bank));
endtask

// The copies of BANK read through HOST_BANK against case SLOT
task automatic check_bank_copies(int bank, int slot, bit run, string when);
  host_write_byte(ADDR_HOST_BANK, 8'(bank), "HOST_BANK");
  host_fetch(ADDR_HOST_BANK, 1, "HOST_BANK");
  sb.check(u_i2c.data_buf[0] == 8'(bank), $sformatf("%s: HOST_BANK reads %h, written %0d", when, u_i2c.data_buf[0], bank));
  host_fetch(ADDR_EGRESS_PERIODS, 2, "EGRESS_PERIODS and EGRESS_STEP");
  sb.check(u_i2c.data_buf[0] == bank_case_periods[slot] && u_i2c.data_buf[1] == bank_case_step[slot],
           $sformatf("%s: EGRESS_PERIODS, EGRESS_STEP of bank %0d read %0d %0d, expected %0d %0d", when, bank,
                     u_i2c.data_buf[0], u_i2c.data_buf[1], bank_case_periods[slot], bank_case_step[slot]));
  host_fetch(ADDR_LINK_CFG_FIRST, IN_LINKS, "LINK_CFG");
  for (int l = 0; l < IN_LINKS; l++)
    sb.check(u_i2c.data_buf[l] == 8'(bank_case_links[slot][l].pair),
             $sformatf("%s: LINK_CFG %0d of bank %0d reads %h, expected %h", when, l, bank, u_i2c.data_buf[l],
                       bank_case_links[slot][l].pair));
  host_fetch(ADDR_PROLOGUE, 3, "PROLOGUE, KERNEL_ID and SOURCE_ID");
  sb.check(u_i2c.data_buf[0] == bank_case_prologue[slot] && u_i2c.data_buf[1] == bank_case_kernel[slot] &&
           u_i2c.data_buf[2] == bank_case_source[slot],
           $sformatf("%s: PROLOGUE, KERNEL_ID, SOURCE_ID of bank %0d read %0d %0d %0d, expected %0d %0d %0d", when, bank,
                     u_i2c.data_buf[0], u_i2c.data_buf[1], u_i2c.data_buf[2], bank_case_prologue[slot],
                     bank_case_kernel[slot], bank_case_source[slot]));
  host_fetch(ADDR_CTRL, 1, "CTRL");
  sb.check(u_i2c.data_buf[0] == case_ctrl(slot, run), $sformatf("%s: CTRL with bank %0d reads %h, expected %h", when, bank,
                                                               u_i2c.data_buf[0], case_ctrl(slot, run)));
endtask

// SWAP REGISTERS
task automatic read_swap(output byte unsigned status, output byte unsigned refused, output byte unsigned count);
  host_fetch(ADDR_SWAP_STATUS, 3, "SWAP_STATUS, SWAP_REFUSED and SWAP_COUNT");
  status = u_i2c.data_buf[0];
  refused = u_i2c.data_buf[1];
  count = u_i2c.data_buf[2];
endtask

// Writes SWAP and returns S, at least three cycles before it comes
task automatic swap_write(logic [7:0] value, output longint acted);
  wait (!i2c_request);
  command_cycle = -1;
  fork
    host_write_byte(ADDR_SWAP, value, "SWAP");
  join_none
  wait (i2c_request);
  while (command_cycle < 0 && i2c_request) @(negedge clk);
  sb.check(command_cycle > cycle + 2, $sformatf("SWAP write: S at %0d, found at %0d", command_cycle, cycle));
  acted = command_cycle;
endtask

// First expected slot at the pins in cycle AT or later
function automatic longint slot_from(longint at);
  longint period = (at - armed_strobe + cfg_ii - 1) / cfg_ii;
  if (at <= armed_strobe) return armed_strobe;
  return slot(int'(period));
endfunction

// Reasons of SWAP_REFUSED for a request in cycle AT, from the copies the bench wrote
function automatic logic [7:0] swap_reasons(longint at, bit in_run, bit shadow_clean);
  int shadow = 1 - swap_active;
  logic [7:0] reasons = '0;
  int active_time = cfg_ii * copy_periods[swap_active] + copy_step[swap_active];
  int shadow_time = cfg_ii * copy_periods[shadow] + copy_step[shadow];
  reasons[SWAP_REFUSED_NOT_RUN] = !in_run;
  reasons[SWAP_REFUSED_BUSY] = swap_boundary >= 0 && at <= swap_boundary + longint'(swap_busy_periods) * cfg_ii - 1;
  reasons[SWAP_REFUSED_SOURCE] = copy_source[shadow] != copy_kernel[swap_active];
  reasons[SWAP_REFUSED_SHORT] = copy_prologue[shadow] < copy_periods[swap_active];
  reasons[SWAP_REFUSED_FIT] = (copy_prologue[shadow] + 1) * cfg_ii > BANK_DEPTH || copy_step[shadow] > cfg_ii - 3;
  reasons[SWAP_REFUSED_EARLY] = shadow_time < active_time - (cfg_ii - 16);
  reasons[SWAP_REFUSED_NOT_CLEAN] = !shadow_clean;
  return reasons;
endfunction

// A swap request in RUN with the expected reasons; a request expected to be taken is booked
// in the scoreboard, so every frame from its boundary on is checked against the new bank
task automatic request_swap(bit shadow_clean, string label, output longint acted);
  logic [7:0] expected;
  swap_issue(shadow_clean, label, acted, expected);
  wait (!i2c_request);
  wait_until(acted + longint'(swap_busy_periods + 2) * cfg_ii);
  check_swap(expected, label);
endtask

// SWAP written; the reasons are those of the state and the copies in S
task automatic swap_issue(bit shadow_clean, string label, output longint acted, output logic [7:0] expected);
  int shadow = 1 - swap_active;
  swap_write(8'(1 << SWAP_REQUEST), acted);
  expected = swap_reasons(acted, bd_state() == SEQ_RUN, shadow_clean);
  if (expected == '0) begin
    swap_boundary = slot_from(acted);
    swap_busy_periods = copy_prologue[shadow] + 2;
    sb.expect_swap(acted, shadow);
    swap_active = shadow;
    active_bank = shadow;
    swaps_taken++;
    $display("cycle %0d: %s: swap to bank %0d at S %0d, boundary slot %0d", cycle, label, shadow, acted, swap_boundary);
  end else $display("cycle %0d: %s: swap request at S %0d, expected refused %b", cycle, label, acted, expected);
endtask

// Swap registers and BANK once the last request has settled
task automatic check_swap(logic [7:0] expected, string label);
  byte unsigned status;
  byte unsigned refused;
  byte unsigned count;

  read_swap(status, refused, count);
  sb.check(refused == expected, $sformatf("%s: SWAP_REFUSED %b, expected %b", label, refused, expected));
  sb.check(count == 8'(swaps_taken), $sformatf("%s: SWAP_COUNT %0d, expected %0d", label, count, swaps_taken));
  sb.check(!status[SWAP_STATUS_PENDING] && !status[SWAP_STATUS_IN_PROGRESS] && status[SWAP_STATUS_BANK] == swap_active[0],
           $sformatf("%s: SWAP_STATUS %b, expected nothing pending or in progress and bank %0d", label, status, swap_active));
  if (expected == '0)
    sb.check(status[SWAP_STATUS_TAKEN] && !status[SWAP_STATUS_CANCELLED],
             $sformatf("%s: SWAP_STATUS %b, the taken request has not reached its boundary", label, status));
  check_bank_reads(swap_active, label);
endtask

// Polls SWAP_STATUS until the shadow bank is clean, within the bounds of a scrub pass after the
// last host write to it; returns 1 when clean
task automatic wait_shadow_clean(string label, output bit clean);
  byte unsigned status;
  longint earliest = shadow_written + longint'(CLEAN_PASS - CLEAN_SLACK) * cfg_ii;
  longint limit = shadow_written + longint'(2 * CLEAN_PASS + CLEAN_SLACK) * cfg_ii;
  clean = 0;
  do begin
    host_read_byte(ADDR_SWAP_STATUS, status);
    clean = status[SWAP_STATUS_CLEAN];
  end while (!clean && cycle < limit);
  sb.check(clean, $sformatf("%s: shadow bank not clean %0d periods after the last host write", label,
                            (cycle - shadow_written) / cfg_ii));
  sb.check(!clean || cycle >= earliest, $sformatf("%s: shadow bank clean %0d periods after the last host write, a pass takes %0d",
                                                  label, (cycle - shadow_written) / cfg_ii, CLEAN_PASS));
  $display("cycle %0d: %s: shadow bank %0s %0d periods after the last host write", cycle, label,
           clean ? "clean" : "not clean", (cycle - shadow_written) / cfg_ii);
endtask

// Any taken write to a shadow setting makes the bank not clean; KERNEL_ID is written again
task automatic touch_shadow(string label);
  int shadow = 1 - swap_active;
  byte unsigned status;
  host_write_byte(ADDR_HOST_BANK, 8'(shadow), "HOST_BANK");
  host_write_byte(ADDR_KERNEL_ID, 8'(copy_kernel[shadow]), "KERNEL_ID again");
  shadow_written = cycle;
  host_read_byte(ADDR_SWAP_STATUS, status);
  sb.check(!status[SWAP_STATUS_CLEAN], $sformatf("%s: SWAP_STATUS %b right after a host write to the shadow bank", label,
                                                 status));
endtask

// One banked register of the shadow bank over I2C
task automatic write_shadow_register(reg_addr_t addr, int value, string what);
  int shadow = 1 - swap_active;
  host_write_byte(ADDR_HOST_BANK, 8'(shadow), "HOST_BANK");
  host_write_byte(addr, 8'(value), what);
  shadow_written = cycle;
  case (addr)
    ADDR_EGRESS_PERIODS: copy_periods[shadow] = value;
    ADDR_EGRESS_STEP: copy_step[shadow] = value;
    ADDR_PROLOGUE: copy_prologue[shadow] = value;
    ADDR_KERNEL_ID: copy_kernel[shadow] = value;
    ADDR_SOURCE_ID: copy_source[shadow] = value;
    default: $fatal(1, "FAIL: no shadow register %h in the bench", addr);
  endcase
  check_refused(0, what);
endtask

// Model and scoreboard with the networks of both banks; every frame from now on by its bank
function automatic void swap_model(int start, int shadow);
  if (rp_model_bank_load(bank_case_bank[start], bank_case_net[start]) != 0)
    $fatal(1, "FAIL: model cannot load %s", bank_case_net[start]);
  if (rp_model_bank_load(bank_case_bank[shadow], bank_case_net[shadow]) != 0)
    $fatal(1, "FAIL: model cannot load %s", bank_case_net[shadow]);
  sb.configure_bank(bank_case_bank[start], bank_case_periods[start], bank_case_step[start]);
  sb.configure_bank(bank_case_bank[shadow], bank_case_periods[shadow], bank_case_step[shadow]);
  sb.start_banks(bank_case_bank[start]);
endfunction

// Each bank's latency constant and egress time + 11 (Latent uplink)
function automatic void check_bank_latency(int slot);
  int bank = bank_case_bank[slot];
  int expected = case_egress_time(slot) + 11;
  sb.check(sb.bank_packets[bank] > 0, $sformatf("no packet of bank %0d", bank));
  sb.check(sb.bank_latency_min[bank] == expected && sb.bank_latency_max[bank] == expected,
           $sformatf("bank %0d latency %0d to %0d cycles, egress time %0d gives %0d", bank, sb.bank_latency_min[bank],
                     sb.bank_latency_max[bank], case_egress_time(slot), expected));
  $display("bank %0d: %0d packets, latency %0d cycles", bank, sb.bank_packets[bank], sb.bank_latency_max[bank]);
endfunction
