// FULL UPSET CAMPAIGN
// Classes are drawn with equal weight, and a flop within its class by bit count. The bench
// gives campaign_sram, which places an SRAM upset in its own memories.

localparam int CAMPAIGN_CLASSES = 5;
localparam int CLASS_SRAM_SINGLE = 3;
localparam int CLASS_SRAM_DOUBLE = 4;
localparam int TABLE_REHIT_GAP = 20000;
localparam int JUDGE_MARGIN = 2000;  // cycles kept after the last scrub deadline for the drain and the report

string campaign_label[CAMPAIGN_CLASSES] = '{"control", "configuration", "datapath", "SRAM single", "SRAM double"};
int campaign_count[CAMPAIGN_CLASSES];
int doubles_executed;
int doubles_scrubbed;
int doubles_missed;
int doubles_late;  // scrub-only double errors whose pass bound ended after the traffic
longint campaign_stop = -1;  // end of the upsets and of the traffic
longint scrub_deadline = -1;  // latest pass bound of a scrub-only double error
bit scrub_busy;  // a double error waits for scrub
bit exec_double_live;
int exec_increments;  // ECC_UNCORRECTED counts caused by executed double errors

// An upset can break the design's own assertions for a while, so they are off up to BACK
task automatic assertions_off_until(longint back);
  $assertoff;
  if (assertions_back < back) assertions_back = back;
endtask

// FLOPS
function automatic void draw_flop(int class_sel, output int index, output int bit_sel);
  int pick = $urandom_range(0, FLOP_CLASS_BITS[class_sel] - 1);
  for (int i = 0; i < FLOP_REGS; i++)
    if (flop_class[i] == class_sel) begin
      if (pick < flop_width[i]) begin
        index = i;
        bit_sel = pick;
        return;
      end
      pick -= flop_width[i];
    end
  index = -1;
  bit_sel = 0;
endfunction

// A datapath upset may corrupt the frames in flight, so assertions stay off for HOLD cycles
task automatic campaign_flop(int class_sel, ref longint table_hit[int], input longint hold);
  int index;
  int bit_sel;

  // A flop table word hit twice before its scrub would hold a double error
  do draw_flop(class_sel, index, bit_sel);
  while (class_sel == FLOP_CLASS_CONFIG && flop_width[index] > 64 && table_hit.exists(index) &&
         cycle - table_hit[index] < TABLE_REHIT_GAP);
  if (class_sel == FLOP_CLASS_CONFIG && flop_width[index] > 64) table_hit[index] = cycle;
  @(negedge clk);
  if (class_sel == FLOP_CLASS_DATAPATH) begin
    sb.add_datapath_upset(cycle, flop_name[index]);
    assertions_off_until(cycle + hold);
  end
  $display("cycle %0d: upset %s bit %0d (%s)", cycle, flop_name[index], bit_sel, campaign_label[class_sel]);
  bd_flip_flop(index, bit_sel);
endtask

// TILE MEMORIES
// ADDR is a word address, 0 to MEM_DEPTH-1. A word is executed when it lies in the active bank
// below step II-1; every other word, in either bank, is read by scrub alone.
// A double error in an executed word flags the frames in flight and is then repaired
task automatic double_executed(int tile, bit weight, int addr, logic [MEM_W-1:0] flips);
  longint avoid[$];
  longint plant;
  longint clean;
  logic [MEM_W-1:0] original;
  int counted;
  int step = addr - BANK_DEPTH * active_bank;

  avoid.push_back(exec_cycle(0, step) - 2);
  plant = safe_cycle(cycle + 1, avoid);
  clean = safe_cycle(plant + cfg_ii, avoid);
  wait_until(plant);
  exec_double_live = 1;
  counted = bd_counter(CNT_ECC_UNCORRECTED);
  original = bd_read_mem(tile, weight, addr);
  bd_write_mem(tile, weight, addr, original ^ flips);
  for (longint p = (plant - slot(0)) / cfg_ii - 1; p <= (clean - slot(0)) / cfg_ii + 1; p++)
    if (exec_cycle(int'(p), step) - 2 >= plant && exec_cycle(int'(p), step) - 2 < clean)
      sb.add_ecc_execution(exec_cycle(int'(p), step));
  wait_until(clean);
  bd_write_mem(tile, weight, addr, original);
  repeat (2 * SAFE_DISTANCE) @(negedge clk);
  exec_increments += bd_counter(CNT_ECC_UNCORRECTED) - counted;
  exec_double_live = 0;
  doubles_executed++;
endtask

// A double error in a word that only scrub reads must be counted within one scrub pass. Counts
// from executed double errors in the meantime are taken off. The check keeps its whole pass
// bound even when that ends after the traffic: the array stays in RUN, so scrub goes on one slot
// a period, and the campaign waits for it. A bound that the watchdog would cut is a failure.
task automatic double_scrubbed(int tile, bit weight, int addr, logic [MEM_W-1:0] flips);
  logic [MEM_W-1:0] original = bd_read_mem(tile, weight, addr);
  int start = bd_counter(CNT_ECC_UNCORRECTED) - exec_increments;
  longint limit = cycle + longint'(SCRUB_PASS + 2) * cfg_ii;
  bit found = 0;

  if (limit > scrub_deadline) scrub_deadline = limit;
  if (campaign_stop >= 0 && limit > campaign_stop) doubles_late++;
  sb.check(max_cycles <= 0 || limit + JUDGE_MARGIN < max_cycles,
           $sformatf("double error in tile %0d word %0d planted at cycle %0d: its pass bound ends at cycle %0d, after the watchdog at %0d",
                     tile, addr, cycle, limit, max_cycles));
  @(negedge clk);
  bd_write_mem(tile, weight, addr, original ^ flips);
  while (!found && cycle < limit) begin
    @(negedge clk);
    found = !exec_double_live && bd_counter(CNT_ECC_UNCORRECTED) - exec_increments > start;
  end
  if (found) doubles_scrubbed++;
  else begin
    doubles_missed++;
    sb.check(0, $sformatf("double error in tile %0d %s word %0d not counted by scrub within %0d periods", tile,
                          weight ? "weight" : "schedule", addr, SCRUB_PASS + 2));
  end
  bd_write_mem(tile, weight, addr, original);
endtask

task automatic tile_upset(bit double_error, ref longint sram_hit[string]);
  int tile;
  bit weight;
  int addr;
  int width;
  string key;
  logic [MEM_W-1:0] flips;

  do begin
    tile = $urandom_range(0, TILES - 1);
    weight = 1'($urandom_range(0, 1));
    addr = $urandom_range(0, MEM_DEPTH - 1);
    key = $sformatf("%0d/%0d/%0d", tile, weight, addr);
  end while ((sram_hit.exists(key) && cycle - sram_hit[key] < tile_rehit_gap()) ||
             (double_error && scrub_busy && !executed_word(addr)));
  sram_hit[key] = cycle;
  width = weight ? WGT_DATA_W + WGT_ECC_W : SCHED_DATA_W + SCHED_ECC_W;
  flips = bit_flips(double_error ? 2 : 1, width);
  $display("cycle %0d: upset tile %0d %s word %0d bits %h (%s)", cycle, tile, weight ? "weight" : "schedule", addr, flips,
           campaign_label[double_error ? CLASS_SRAM_DOUBLE : CLASS_SRAM_SINGLE]);
  if (!double_error) begin
    @(negedge clk);
    bd_write_mem(tile, weight, addr, bd_read_mem(tile, weight, addr) ^ flips);
  end else if (executed_word(addr)) double_executed(tile, weight, addr, flips);
  else begin
    scrub_busy = 1;
    fork
      begin
        double_scrubbed(tile, weight, addr, flips);
        scrub_busy = 0;
      end
    join_none
  end
endtask

// CAMPAIGN LOOP
// One upset every UPSET_SPACING cycles up to STOP, then the pending scrub checks end
task automatic campaign_run(longint stop, longint hold);
  longint sram_hit[string];
  longint table_hit[int];

  campaign_stop = stop;
  while (cycle + UPSET_SPACING < stop) begin
    int class_sel = $urandom_range(0, CAMPAIGN_CLASSES - 1);
    repeat (UPSET_SPACING - 1) @(negedge clk);
    if (class_sel <= FLOP_CLASS_DATAPATH) campaign_flop(class_sel, table_hit, hold);
    else campaign_sram(class_sel == CLASS_SRAM_DOUBLE, sram_hit);
    campaign_count[class_sel]++;
  end
endtask

// Every corrupted frame is tied to one datapath upset, and an alarm only follows executed
// double errors
task automatic campaign_report();
  sb.check(sb.corrupted <= campaign_count[FLOP_CLASS_DATAPATH],
           $sformatf("%0d frames corrupted by %0d datapath upsets", sb.corrupted, campaign_count[FLOP_CLASS_DATAPATH]));
  sb.check(alarm === (doubles_executed > 0), $sformatf("alarm %b after %0d executed double errors", alarm, doubles_executed));
  $display("tile double errors: %0d in executed words (%0d uncorrectable executions booked), %0d found by scrub, %0d missed",
           doubles_executed, sb.ecc_exec.size(), doubles_scrubbed, doubles_missed);
  $display("tile double errors: %0d read by scrub alone had their bound of %0d periods end after the traffic (cycle %0d), and were waited for in RUN up to cycle %0d",
           doubles_late, SCRUB_PASS + 2, campaign_stop, scrub_deadline);
  $display("flop list: %0d registers, %0d control, %0d configuration and %0d datapath bits", FLOP_REGS,
           FLOP_CLASS_BITS[FLOP_CLASS_CONTROL], FLOP_CLASS_BITS[FLOP_CLASS_CONFIG], FLOP_CLASS_BITS[FLOP_CLASS_DATAPATH]);
endtask
