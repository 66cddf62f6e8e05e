// UPSET INJECTION
// Every upset inverts one bit between two clock edges. A triplicated register is hit in one
// copy only, and an SRAM word in one bit only, so every upset here must leave every frame
// exactly as the model gives it.

localparam int UPSET_SPACING = 500;
localparam int UPSET_CYCLES = 200000;
// A word hit again before scrub has repaired it would hold a double error, which this
// campaign does not cover, so a word is hit at most once in this window. A tile word that is
// not executed is repaired only by scrub, whose pass over both banks of both memories takes up
// to SCRUB_PASS periods, so a tile word waits at least that long (tile_rehit_gap).
localparam int SRAM_REHIT_GAP = 20000;

function automatic longint tile_rehit_gap();
  longint pass = longint'(SCRUB_PASS + 4) * cfg_ii;
  return pass > SRAM_REHIT_GAP ? pass : SRAM_REHIT_GAP;
endfunction

int upset_count[string];

task automatic upset_tile_register(int tile, int which);
  int copy_sel = $urandom_range(0, 2);
  int bit_sel = $urandom_range(0, tile_register_width(which) - 1);
  bd_flip_tile_register(tile, which, copy_sel, bit_sel);
endtask

task automatic upset_core_register(int which);
  int copy_sel = $urandom_range(0, 2);
  int bit_sel = $urandom_range(0, core_register_width(which) - 1);
  bd_flip_core_register(which, copy_sel, bit_sel);
endtask

// One upset of a random class
task automatic inject_upset(ref longint sram_hit[string]);
  int kind = $urandom_range(0, 3);
  int tile = $urandom_range(0, TILES - 1);
  @(negedge clk);
  #1;
  case (kind)
    0: begin
      upset_tile_register(tile, $urandom_range(0, 9));
      upset_count["tile control"]++;
    end
    1: begin
      upset_core_register($urandom_range(0, 16));
      upset_count["sequencer, front end and configuration"]++;
    end
    2: begin
      bit weight;
      int addr;
      int width;
      int bit_sel;
      logic [MEM_W-1:0] word;
      string key;
      do begin
        weight = 1'($urandom_range(0, 1));
        addr = $urandom_range(0, MEM_DEPTH - 1);
        key = $sformatf("%0d/%0d/%0d", tile, weight, addr);
      end while (sram_hit.exists(key) && cycle - sram_hit[key] < tile_rehit_gap());
      sram_hit[key] = cycle;
      width = weight ? WGT_DATA_W + WGT_ECC_W : SCHED_DATA_W + SCHED_ECC_W;
      word = bd_read_mem(tile, weight, addr);
      bit_sel = $urandom_range(0, width - 1);
      word[bit_sel] = ~word[bit_sel];
      bd_write_mem(tile, weight, addr, word);
      upset_count["SRAM bit"]++;
    end
    default: begin
      bd_flip_tile_sync(tile, $urandom_range(0, 2));
      upset_count["tile sync copy"]++;
    end
  endcase
endtask
