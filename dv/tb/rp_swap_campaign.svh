// FULL UPSET CAMPAIGN ACROSS SWAPS
// Shared by both benches, after rp_campaign.svh. The classes, draws and attribution are those of
// the full campaign. Only the place of a tile word in time changes: the bench books every swap
// here, so the words that the tiles execute follow the prologue and kernel of each bank.

localparam int SWAP_EVERY = 64;  // frames between two swap requests
localparam int EXEC_LOOKAHEAD = 8;  // periods in which a double error counts as executed
localparam int PASS_SLACK = 16;  // periods around the bounds of a clean pass

int history_prologue[MEM_BANKS];  // PROLOGUE of each bank, as loaded
int history_period[$];  // boundary periods, the start first
int history_bank[$];
bit swap_in_flight;  // a SWAP write is on the bus and its boundary not yet booked
int scrub_bank = -1;  // bank of the double error that waits for scrub
bit bank_dirty[MEM_BANKS];  // a double error found in the bank since its last host write
bit bank_maybe_dirty[MEM_BANKS];  // an executed double error that scrub may have found
longint bank_written[MEM_BANKS] = '{-1, -1};  // last host write to the bank
int swap_requests;
int swap_refusals;
int recoveries;
int new_flop_count[string];

// BANK HISTORY
function automatic void history_start(int bank);
  history_period.delete();
  history_bank.delete();
  history_period.push_back(0);
  history_bank.push_back(bank);
endfunction

function automatic void history_book(longint boundary_slot, int bank);
  history_period.push_back(int'((boundary_slot - armed_strobe) / cfg_ii));
  history_bank.push_back(bank);
endfunction

// Word that step 0 of period P reads. A start runs the kernel from period 0, and a swap the
// prologue of its new bank from its boundary.
function automatic int history_base(int p);
  int i = history_period.size() - 1;
  int bank;
  int kernel;
  while (i > 0 && history_period[i] > p) i--;
  bank = history_bank[i];
  kernel = BANK_DEPTH * bank + history_prologue[bank] * cfg_ii;
  if (i == 0 || p - history_period[i] >= history_prologue[bank]) return kernel;
  return BANK_DEPTH * bank + (p - history_period[i]) * cfg_ii;
endfunction

function automatic int current_period();
  return cycle <= armed_strobe ? 0 : int'((cycle - armed_strobe) / cfg_ii);
endfunction

// Execution cycles of word ADDR in periods FIRST to LAST; step II-1 is the maintenance slot
function automatic void word_executions(int addr, int first, int last, ref longint execs[$]);
  execs.delete();
  for (int p = first < 0 ? 0 : first; p <= last; p++) begin
    int step = addr - history_base(p);
    if (step >= 0 && step < cfg_ii - 1) execs.push_back(exec_cycle(p, step));
  end
endfunction

function automatic bit executed_soon(int addr);
  longint execs[$];
  word_executions(addr, current_period(), current_period() + EXEC_LOOKAHEAD, execs);
  foreach (execs[i]) if (execs[i] - 2 > cycle + 2 * SAFE_DISTANCE) return 1;
  return 0;
endfunction

// NEW FLOPS
function automatic string new_flop_group(string name);
  if (sb.has_prefix(name, "u_core.u_seq_swap.u_swap_ctrl.u_clean")) return "shadow-clean state";
  if (sb.has_prefix(name, "u_core.u_seq_swap.u_swap_ctrl.u_bank")) return "bank bit";
  if (sb.has_prefix(name, "u_core.u_seq_swap.u_swap_ctrl.u_base")) return "swap base";
  if (sb.has_prefix(name, "u_core.u_seq_swap.u_swap_ctrl.u_")) return "swap control";
  if (sb.has_prefix(name, "u_core.u_seq_swap.u_swap_ctrl.")) return "swap read path";
  if (sb.has_prefix(name, "u_core.u_cfg_store.g_bank") || sb.has_prefix(name, "u_scorer.g_bank")) return "banked copies";
  if (sb.has_prefix(name, "u_core.u_cfg_store.u_host_bank") || sb.has_prefix(name, "u_core.u_cfg_store.u_bank_wr"))
    return "host bank select";
  if (sb.has_prefix(name, "u_core.u_seq_swap.u_sequencer.g_sync") && name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "base_r")
    return "sequencer base";
  if (sb.has_prefix(name, "u_core.u_array.") && name.len() > 14 && name.substr(name.len() - 14, name.len() - 4) == "base_copy_r")
    return "tile base";
  if (name == "u_core.u_egress.bank_r" || name == "u_core.u_selftest.check_bank_r") return "frame bank";
  return "";
endfunction

// Same draw as campaign_flop, with the new flops tallied by group and class
task automatic swap_campaign_flop(int class_sel, ref longint table_hit[int], input longint hold);
  int index;
  int bit_sel;
  string group;

  do draw_flop(class_sel, index, bit_sel);
  while (class_sel == FLOP_CLASS_CONFIG && flop_width[index] > 64 && table_hit.exists(index) &&
         cycle - table_hit[index] < TABLE_REHIT_GAP);
  if (class_sel == FLOP_CLASS_CONFIG && flop_width[index] > 64) table_hit[index] = cycle;
  @(negedge clk);
  if (class_sel == FLOP_CLASS_DATAPATH) begin
    sb.add_datapath_upset(cycle, flop_name[index]);
    assertions_off_until(cycle + hold);
  end
  group = new_flop_group(flop_name[index]);
  if (group != "") new_flop_count[$sformatf("%s (%s)", group, campaign_label[class_sel])]++;
  $display("cycle %0d: upset %s bit %0d (%s)", cycle, flop_name[index], bit_sel, campaign_label[class_sel]);
  bd_flip_flop(index, bit_sel);
endtask

// TILE MEMORIES
// A double error in a word with an execution in the next EXEC_LOOKAHEAD periods flags the frames
// that execute it while it is planted and is then repaired. Any other word waits for scrub.
task automatic swap_double_executed(int tile, bit weight, int addr, logic [MEM_W-1:0] flips);
  longint execs[$];
  longint avoid[$];
  longint first = -1;
  longint plant;
  longint clean;
  logic [MEM_W-1:0] original;
  int counted;

  word_executions(addr, current_period(), current_period() + EXEC_LOOKAHEAD, execs);
  foreach (execs[i]) if (first < 0 && execs[i] - 2 > cycle + 2 * SAFE_DISTANCE) first = execs[i];
  avoid.push_back(first - 2);
  plant = safe_cycle(first - cfg_ii + 1 > cycle + 1 ? first - cfg_ii + 1 : cycle + 1, avoid);
  clean = safe_cycle(plant + cfg_ii, avoid);
  wait_until(plant);
  counted = bd_counter(CNT_ECC_UNCORRECTED);
  original = bd_read_mem(tile, weight, addr);
  bd_write_mem(tile, weight, addr, original ^ flips);
  word_executions(addr, int'((plant - armed_strobe) / cfg_ii) - 1, int'((clean - armed_strobe) / cfg_ii) + 1, execs);
  foreach (execs[i]) if (execs[i] - 2 >= plant && execs[i] - 2 < clean) sb.add_ecc_execution(execs[i]);
  wait_until(clean);
  bd_write_mem(tile, weight, addr, original);
  repeat (2 * SAFE_DISTANCE) @(negedge clk);
  exec_increments += bd_counter(CNT_ECC_UNCORRECTED) - counted;
  bank_maybe_dirty[addr / BANK_DEPTH] = 1;
  doubles_executed++;
endtask

task automatic swap_tile_upset(bit double_error, ref longint sram_hit[string]);
  int tile;
  bit weight;
  int addr;
  int width;
  string key;
  logic [MEM_W-1:0] flips;

  // The history must not change under a double error, so none starts while a SWAP write is out
  if (double_error) wait (!swap_in_flight);
  do begin
    tile = $urandom_range(0, TILES - 1);
    weight = 1'($urandom_range(0, 1));
    addr = $urandom_range(0, MEM_DEPTH - 1);
    key = $sformatf("%0d/%0d/%0d", tile, weight, addr);
  end while ((sram_hit.exists(key) && cycle - sram_hit[key] < tile_rehit_gap()) ||
             (double_error && scrub_busy && !executed_soon(addr)));
  sram_hit[key] = cycle;
  width = weight ? WGT_DATA_W + WGT_ECC_W : SCHED_DATA_W + SCHED_ECC_W;
  flips = bit_flips(double_error ? 2 : 1, width);
  $display("cycle %0d: upset tile %0d %s word %0d bits %h (%s)", cycle, tile, weight ? "weight" : "schedule", addr, flips,
           campaign_label[double_error ? CLASS_SRAM_DOUBLE : CLASS_SRAM_SINGLE]);
  if (!double_error) begin
    @(negedge clk);
    bd_write_mem(tile, weight, addr, bd_read_mem(tile, weight, addr) ^ flips);
  end else if (executed_soon(addr)) begin
    exec_double_live = 1;
    swap_double_executed(tile, weight, addr, flips);
    exec_double_live = 0;
  end else begin
    scrub_busy = 1;
    scrub_bank = addr / BANK_DEPTH;
    fork
      begin
        int found = doubles_scrubbed;
        double_scrubbed(tile, weight, addr, flips);
        if (doubles_scrubbed > found) bank_dirty[scrub_bank] = 1;
        scrub_bank = -1;
        scrub_busy = 0;
      end
    join_none
  end
endtask

// CAMPAIGN LOOP
task automatic swap_campaign_run(longint stop, longint hold);
  longint sram_hit[string];
  longint table_hit[int];

  campaign_stop = stop;
  while (cycle + UPSET_SPACING < stop) begin
    int class_sel = $urandom_range(0, CAMPAIGN_CLASSES - 1);
    repeat (UPSET_SPACING - 1) @(negedge clk);
    if (class_sel <= FLOP_CLASS_DATAPATH) swap_campaign_flop(class_sel, table_hit, hold);
    else swap_campaign_sram(class_sel == CLASS_SRAM_DOUBLE, sram_hit);
    campaign_count[class_sel]++;
  end
endtask

// SWAP REQUESTS
// A datapath upset of the register read path can change a read, so a read that differs from
// the expected value right after such an upset is read once more
function automatic bit datapath_upset_since(longint from);
  return sb.upset_at.size() > 0 && sb.upset_at[$] >= from - 2;
endfunction

// Clean state of BANK as the bench knows it: 1 clean, 0 not clean, -1 unknown
function automatic int expected_clean(int bank);
  longint written = bank_written[bank];
  if (bank_dirty[bank]) return 0;
  if (written >= 0 && cycle < written + longint'(CLEAN_PASS - PASS_SLACK) * cfg_ii) return 0;
  if (written >= 0 && cycle < written + longint'(2 * CLEAN_PASS + PASS_SLACK) * cfg_ii) return -1;
  return bank_maybe_dirty[bank] ? -1 : 1;
endfunction

// Whether the clean state of BANK may change within the next request
function automatic bit clean_unsettled(int bank);
  longint written = bank_written[bank];
  return written >= 0 && cycle >= written + longint'(CLEAN_PASS - PASS_SLACK) * cfg_ii &&
         cycle < written + longint'(2 * CLEAN_PASS + PASS_SLACK) * cfg_ii;
endfunction

function automatic bit needs_recovery(int bank, bit clean);
  return !clean && (bank_dirty[bank] || bank_written[bank] < 0 ||
                    cycle >= bank_written[bank] + longint'(2 * CLEAN_PASS + PASS_SLACK) * cfg_ii);
endfunction

function automatic void note_host_write(int bank);
  bank_written[bank] = cycle;
  bank_dirty[bank] = 0;
  bank_maybe_dirty[bank] = 0;
endfunction

function automatic void swap_campaign_report();
  $display("swaps: %0d requests, %0d taken, %0d refused, %0d shadow banks written again after a double error",
           swap_requests, swap_requests - swap_refusals, swap_refusals, recoveries);
  foreach (new_flop_count[group]) $display("new flops: %0d upsets of %s", new_flop_count[group], group);
  if (new_flop_count.size() == 0) $display("new flops: no upset");
endfunction
