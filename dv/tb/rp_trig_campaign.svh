`include "rp_campaign.svh"

// RAW STORE
// An SRAM upset goes to a tile memory or the raw store by their bit counts
localparam int TILE_WORD_BITS = SCHED_DATA_W + SCHED_ECC_W + WGT_DATA_W + WGT_ECC_W;

int raw_count[CAMPAIGN_CLASSES];
int raw_live;  // raw store upsets in a row of a frame not yet decided or read out
longint raw_hit[int];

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
           owner >= 0 ? $sformatf("frame tag %0d", owner) : "no live frame", campaign_label[double_error ? CLASS_SRAM_DOUBLE : CLASS_SRAM_SINGLE]);
endtask

task automatic campaign_sram(bit double_error, ref longint sram_hit[string]);
  int tile_bits = TILES * MEM_DEPTH * TILE_WORD_BITS;
  int raw_bits = RAW_DEPTH * RAW_ROW_W;
  if ($urandom_range(0, tile_bits + raw_bits - 1) < raw_bits) raw_upset(double_error, raw_hit);
  else tile_upset(double_error, sram_hit);
endtask

task automatic test_upset_full();
  longint stop;

  sb.check(FLOP_CLASS_BITS[FLOP_CLASS_CONTROL] > 0 && FLOP_CLASS_BITS[FLOP_CLASS_CONFIG] > 0 &&
           FLOP_CLASS_BITS[FLOP_CLASS_DATAPATH] > 0, "a flop class of the list is empty");
  bring_up(1, 60);
  stop = cycle + UPSET_CYCLES;
  fork
    u_fe.run(UPSET_CYCLES / cfg_ii);
    campaign_run(stop, missing_after + 2 * cfg_ii);
  join
  wait (scrub_busy == 0);
  final_checks();

  campaign_report();
  for (int c = 0; c < CAMPAIGN_CLASSES; c++)
    $display("upsets: %0d %s%s", campaign_count[c], campaign_label[c],
             c >= CLASS_SRAM_SINGLE ? $sformatf(" (%0d in the raw store)", raw_count[c]) : "");
  $display("raw store: %0d upsets in rows of live frames, %0d packets read with a planted double error",
           raw_live, tsb.doubles_read);
  $display("decisions: %0d, %0d with the ECC flag; packets: %0d; %0d frames corrupted by datapath upsets", tsb.outputs_seen,
           tsb.flag_count[FLAG_ECC], tsb.packets_seen, sb.corrupted);
endtask
