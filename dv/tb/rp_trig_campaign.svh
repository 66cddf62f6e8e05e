// FULL UPSET CAMPAIGN, TRIGGER VARIANT
// Classes are drawn with equal weight. A flop is drawn within its class by bit count, and an
// SRAM upset goes to a tile memory or the raw store by their bit counts.

localparam int CAMPAIGN_CLASSES = 5;
localparam int CLASS_SRAM_SINGLE = 3;
localparam int CLASS_SRAM_DOUBLE = 4;
localparam int TABLE_REHIT_GAP = 20000;
localparam int SCRUB_PASS = 256;  // maintenance slots for one pass over both memories
localparam int RAW_DEPTH = 256;
localparam int RAW_ROW_W = 176;  // three banks of 64, 64 and 48 bits
localparam int RAW_CODE_W = FE_W + 9;
localparam int TILE_WORD_BITS = SCHED_DATA_W + SCHED_ECC_W + WGT_DATA_W + WGT_ECC_W;

string campaign_label[CAMPAIGN_CLASSES] = '{"control", "configuration", "datapath", "SRAM single", "SRAM double"};
int campaign_count[CAMPAIGN_CLASSES];
int raw_count[CAMPAIGN_CLASSES];
int raw_live;  // raw store upsets in a row of a frame not yet decided or read out
longint assertions_back = -1;
int doubles_executed;
int doubles_scrubbed;
int doubles_missed;
bit scrub_busy;
bit exec_double_live;
int exec_increments;

// A datapath upset can break the design's own assertions for the frames in flight
always @(negedge clk)
  if (cycle == assertions_back) $asserton;

function automatic longint exec_cycle(int period, int step);
  return slot(period) + START_LAT + step;
endfunction

function automatic logic [MEM_W-1:0] bit_flips(int count, int width);
  logic [MEM_W-1:0] flips = '0;
  while ($countones(flips) < count) flips[$urandom % width] = 1;
  return flips;
endfunction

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

// RAW STORE ROWS
function automatic logic [RAW_ROW_W-1:0] raw_row_read(int addr);
  return {dut.u_raw_pipe.u_store.g_bank[2].u_ram.mem_r[addr], dut.u_raw_pipe.u_store.g_bank[1].u_ram.mem_r[addr],
          dut.u_raw_pipe.u_store.g_bank[0].u_ram.mem_r[addr]};
endfunction

function automatic void raw_row_write(int addr, logic [RAW_ROW_W-1:0] row);
  dut.u_raw_pipe.u_store.g_bank[0].u_ram.mem_r[addr] = row[63:0];
  dut.u_raw_pipe.u_store.g_bank[1].u_ram.mem_r[addr] = row[127:64];
  dut.u_raw_pipe.u_store.g_bank[2].u_ram.mem_r[addr] = row[175:128];
endfunction

// Tag of the live frame whose input word the row holds, or -1. Live frames wait for their
// decision or their readout, and a frame hit already is left out to avoid a second error.
function automatic int raw_row_owner(logic [RAW_ROW_W-1:0] row, ref longint hit[int]);
  logic [TAG_W-1:0] live[$];
  foreach (sb.pending[i]) live.push_back(sb.pending[i].tag);
  foreach (tsb.queued_tags[i]) live.push_back(tsb.queued_tags[i]);
  foreach (live[i]) begin
    int tag = int'(live[i]);
    if (!tsb.raw_seen.exists(tag)) continue;
    for (int k = 0; k < FE_WORDS; k++)
      if (row[FE_W-1:0] == tsb.raw_seen[tag][FE_W*k+:FE_W])
        return hit.exists(tag) && cycle - hit[tag] < SRAM_REHIT_GAP ? -2 : tag;
  end
  return -1;
endfunction

// Store writes come in cycles 1 to 4 of a frame, so upsets land later in the period
task automatic raw_upset(bit double_error, ref longint hit[int]);
  int addr;
  int owner;
  logic [RAW_ROW_W-1:0] row;
  logic [RAW_ROW_W-1:0] flips;

  @(negedge clk);
  while (((cycle - armed_strobe) % cfg_ii + cfg_ii) % cfg_ii < FE_WORDS + 3) @(negedge clk);
  do begin
    addr = $urandom_range(0, RAW_DEPTH - 1);
    row = raw_row_read(addr);
    owner = raw_row_owner(row, hit);
  end while (owner == -2);
  flips = '0;
  if (double_error)
    while ($countones(flips) < 2) flips[$urandom_range(0, RAW_CODE_W - 1)] = 1;
  else flips[$urandom_range(0, RAW_ROW_W - 1)] = 1;
  raw_row_write(addr, row ^ flips);
  raw_count[double_error ? CLASS_SRAM_DOUBLE : CLASS_SRAM_SINGLE]++;
  if (owner >= 0) begin
    hit[owner] = cycle;
    raw_live++;
    if (double_error) tsb.ecc_expect[owner] = ECC_DOUBLE;
    else if (!tsb.ecc_expect.exists(owner)) tsb.ecc_expect[owner] = ECC_SINGLE_MAYBE;
  end
  $display("cycle %0d: upset raw row %0d bits %h, %s (%s)", cycle, addr, flips,
           owner >= 0 ? $sformatf("frame tag %0d", owner) : "no live frame", campaign_label[double_error ? 4 : 3]);
endtask

// TILE MEMORIES
// A double error in an executed word flags the frames in flight and is then repaired
task automatic double_executed(int tile, bit weight, int addr, logic [MEM_W-1:0] flips);
  longint avoid[$];
  longint plant;
  longint clean;
  logic [MEM_W-1:0] original;
  int counted;

  avoid.push_back(exec_cycle(0, addr) - 2);
  plant = safe_cycle(cycle + 1, avoid);
  clean = safe_cycle(plant + cfg_ii, avoid);
  wait_until(plant);
  exec_double_live = 1;
  counted = bd_counter(CNT_ECC_UNCORRECTED);
  original = bd_read_mem(tile, weight, addr);
  bd_write_mem(tile, weight, addr, original ^ flips);
  for (longint p = (plant - slot(0)) / cfg_ii - 1; p <= (clean - slot(0)) / cfg_ii + 1; p++)
    if (exec_cycle(int'(p), addr) - 2 >= plant && exec_cycle(int'(p), addr) - 2 < clean)
      sb.add_ecc_execution(exec_cycle(int'(p), addr));
  wait_until(clean);
  bd_write_mem(tile, weight, addr, original);
  repeat (2 * SAFE_DISTANCE) @(negedge clk);
  exec_increments += bd_counter(CNT_ECC_UNCORRECTED) - counted;
  exec_double_live = 0;
  doubles_executed++;
endtask

// A double error in a word that only scrub reads must be counted within one scrub pass
task automatic double_scrubbed(int tile, bit weight, int addr, logic [MEM_W-1:0] flips);
  logic [MEM_W-1:0] original = bd_read_mem(tile, weight, addr);
  int start = bd_counter(CNT_ECC_UNCORRECTED) - exec_increments;
  longint limit = cycle + longint'(SCRUB_PASS + 2) * cfg_ii;
  bit found = 0;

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
    addr = $urandom_range(0, STEPS - 1);
    key = $sformatf("%0d/%0d/%0d", tile, weight, addr);
  end while ((sram_hit.exists(key) && cycle - sram_hit[key] < SRAM_REHIT_GAP) ||
             (double_error && scrub_busy && addr >= cfg_ii - 1));
  sram_hit[key] = cycle;
  width = weight ? WGT_DATA_W + WGT_ECC_W : SCHED_DATA_W + SCHED_ECC_W;
  flips = bit_flips(double_error ? 2 : 1, width);
  $display("cycle %0d: upset tile %0d %s word %0d bits %h (%s)", cycle, tile, weight ? "weight" : "schedule", addr, flips,
           campaign_label[double_error ? 4 : 3]);
  if (!double_error) begin
    @(negedge clk);
    bd_write_mem(tile, weight, addr, bd_read_mem(tile, weight, addr) ^ flips);
  end else if (addr < cfg_ii - 1) double_executed(tile, weight, addr, flips);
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

// CAMPAIGN
task automatic test_upset_full();
  longint sram_hit[string];
  longint raw_hit[int];
  longint table_hit[int];
  longint stop;
  int frames = UPSET_CYCLES / cfg_ii;
  int tile_bits = TILES * STEPS * TILE_WORD_BITS;
  int raw_bits = RAW_DEPTH * RAW_ROW_W;

  sb.check(FLOP_CLASS_BITS[FLOP_CLASS_CONTROL] > 0 && FLOP_CLASS_BITS[FLOP_CLASS_CONFIG] > 0 &&
           FLOP_CLASS_BITS[FLOP_CLASS_DATAPATH] > 0, "a flop class of the list is empty");
  bring_up(1, 60);
  stop = cycle + UPSET_CYCLES;
  fork
    u_fe.run(frames);
    begin
      while (cycle + UPSET_SPACING < stop) begin
        int class_sel = $urandom_range(0, CAMPAIGN_CLASSES - 1);
        repeat (UPSET_SPACING - 1) @(negedge clk);
        if (class_sel <= FLOP_CLASS_DATAPATH) begin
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
            $assertoff;
            assertions_back = cycle + missing_after + 2 * cfg_ii;
          end else if (flop_name[index].substr(0, 23) == "u_core.u_sequencer.sync_") begin
            // The sequencer asserts that its three sync copies agree, which this upset breaks until the next edge
            $assertoff;
            if (assertions_back < cycle + 2) assertions_back = cycle + 2;
          end
          $display("cycle %0d: upset %s bit %0d (%s)", cycle, flop_name[index], bit_sel, campaign_label[class_sel]);
          flop_force(index, bit_sel);
          #1;
          flop_release(index);
        end else if ($urandom_range(0, tile_bits + raw_bits - 1) < raw_bits)
          raw_upset(class_sel == CLASS_SRAM_DOUBLE, raw_hit);
        else tile_upset(class_sel == CLASS_SRAM_DOUBLE, sram_hit);
        campaign_count[class_sel]++;
      end
    end
  join
  wait (scrub_busy == 0);
  final_checks();

  sb.check(sb.corrupted <= campaign_count[FLOP_CLASS_DATAPATH],
           $sformatf("%0d frames corrupted by %0d datapath upsets", sb.corrupted, campaign_count[FLOP_CLASS_DATAPATH]));
  sb.check(alarm === (doubles_executed > 0), $sformatf("alarm %b after %0d executed double errors", alarm, doubles_executed));
  for (int c = 0; c < CAMPAIGN_CLASSES; c++)
    $display("upsets: %0d %s%s", campaign_count[c], campaign_label[c],
             c >= CLASS_SRAM_SINGLE ? $sformatf(" (%0d in the raw store)", raw_count[c]) : "");
  $display("tile double errors: %0d in executed words (%0d uncorrectable executions booked), %0d found by scrub, %0d missed",
           doubles_executed, sb.ecc_exec.size(), doubles_scrubbed, doubles_missed);
  $display("raw store: %0d upsets in rows of live frames, %0d packets read with a planted double error",
           raw_live, tsb.doubles_read);
  $display("decisions: %0d, %0d with the ECC flag; packets: %0d; %0d frames corrupted by datapath upsets", tsb.outputs_seen,
           tsb.flag_count[FLAG_ECC], tsb.packets_seen, sb.corrupted);
  $display("flop list: %0d registers, %0d control, %0d configuration and %0d datapath bits", FLOP_REGS,
           FLOP_CLASS_BITS[FLOP_CLASS_CONTROL], FLOP_CLASS_BITS[FLOP_CLASS_CONFIG], FLOP_CLASS_BITS[FLOP_CLASS_DATAPATH]);
endtask
