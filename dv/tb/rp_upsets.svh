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

`define RP_UP_COPY(path) \
  begin \
    int copy_sel = $urandom_range(0, 2); \
    int bit_sel; \
    case (copy_sel) \
      0: begin bit_sel = $urandom_range(0, $bits(path.copy0_r) - 1); path.copy0_r[bit_sel] = ~path.copy0_r[bit_sel]; end \
      1: begin bit_sel = $urandom_range(0, $bits(path.copy1_r) - 1); path.copy1_r[bit_sel] = ~path.copy1_r[bit_sel]; end \
      default: begin bit_sel = $urandom_range(0, $bits(path.copy2_r) - 1); path.copy2_r[bit_sel] = ~path.copy2_r[bit_sel]; end \
    endcase \
  end

`define RP_UP_TILE_REG(row, col) \
  case (which) \
    0: `RP_UP_COPY(`RP_BD_CORE.u_array.g_row[row].g_col[col].u_tile.u_ctrl.u_step) \
    1: `RP_UP_COPY(`RP_BD_CORE.u_array.g_row[row].g_col[col].u_tile.u_ctrl.u_run) \
    2: `RP_UP_COPY(`RP_BD_CORE.u_array.g_row[row].g_col[col].u_tile.u_mem.u_dec_ctrl) \
    3: `RP_UP_COPY(`RP_BD_CORE.u_array.g_row[row].g_col[col].u_tile.u_mem.u_stage) \
    4: `RP_UP_COPY(`RP_BD_CORE.u_array.g_row[row].g_col[col].u_tile.u_mem.u_maint.u_pend) \
    5: `RP_UP_COPY(`RP_BD_CORE.u_array.g_row[row].g_col[col].u_tile.u_mem.u_exec_ue) \
    6: `RP_UP_COPY(`RP_BD_CORE.u_array.g_row[row].g_col[col].u_tile.u_mem.u_maint.u_watch) \
    7: `RP_UP_COPY(`RP_BD_CORE.u_array.g_row[row].g_col[col].u_tile.u_mem.u_maint.u_chk) \
    8: `RP_UP_COPY(`RP_BD_CORE.u_array.g_row[row].g_col[col].u_tile.u_compute.u_acc_ctrl) \
    default: `RP_UP_COPY(`RP_BD_CORE.u_array.g_row[row].g_col[col].u_tile.u_compute.u_rq_ctrl) \
  endcase

`define RP_UP_TILE_SYNC(row, col) \
  `RP_BD_CORE.u_array.g_row[row].g_col[col].u_tile.u_ctrl.period_copy_r[copy_sel] = \
      ~`RP_BD_CORE.u_array.g_row[row].g_col[col].u_tile.u_ctrl.period_copy_r[copy_sel];

task automatic upset_tile_register(int tile, int which);
  case (tile)
    0: `RP_UP_TILE_REG(0, 0)
    1: `RP_UP_TILE_REG(0, 1)
    2: `RP_UP_TILE_REG(0, 2)
    3: `RP_UP_TILE_REG(0, 3)
    4: `RP_UP_TILE_REG(1, 0)
    5: `RP_UP_TILE_REG(1, 1)
    6: `RP_UP_TILE_REG(1, 2)
    7: `RP_UP_TILE_REG(1, 3)
    8: `RP_UP_TILE_REG(2, 0)
    9: `RP_UP_TILE_REG(2, 1)
    10: `RP_UP_TILE_REG(2, 2)
    11: `RP_UP_TILE_REG(2, 3)
    12: `RP_UP_TILE_REG(3, 0)
    13: `RP_UP_TILE_REG(3, 1)
    14: `RP_UP_TILE_REG(3, 2)
    default: `RP_UP_TILE_REG(3, 3)
  endcase
endtask

task automatic upset_tile_sync(int tile, int copy_sel);
  case (tile)
    0: `RP_UP_TILE_SYNC(0, 0)
    1: `RP_UP_TILE_SYNC(0, 1)
    2: `RP_UP_TILE_SYNC(0, 2)
    3: `RP_UP_TILE_SYNC(0, 3)
    4: `RP_UP_TILE_SYNC(1, 0)
    5: `RP_UP_TILE_SYNC(1, 1)
    6: `RP_UP_TILE_SYNC(1, 2)
    7: `RP_UP_TILE_SYNC(1, 3)
    8: `RP_UP_TILE_SYNC(2, 0)
    9: `RP_UP_TILE_SYNC(2, 1)
    10: `RP_UP_TILE_SYNC(2, 2)
    11: `RP_UP_TILE_SYNC(2, 3)
    12: `RP_UP_TILE_SYNC(3, 0)
    13: `RP_UP_TILE_SYNC(3, 1)
    14: `RP_UP_TILE_SYNC(3, 2)
    default: `RP_UP_TILE_SYNC(3, 3)
  endcase
endtask

task automatic upset_core_register(int which);
  case (which)
    0: `RP_UP_COPY(`RP_BD_CORE.u_sequencer.u_state)
    1: `RP_UP_COPY(`RP_BD_CORE.u_sequencer.u_phase)
    2: `RP_UP_COPY(`RP_BD_CORE.u_sequencer.u_period)
    3: `RP_UP_COPY(`RP_BD_CORE.u_sequencer.u_elapsed)
    4: `RP_UP_COPY(`RP_BD_CORE.u_sequencer.u_run)
    5: `RP_UP_COPY(`RP_BD_CORE.u_sequencer.u_tokens)
    6: `RP_UP_COPY(`RP_BD_CORE.u_fe_port.u_strobe)
    7: `RP_UP_COPY(`RP_BD_CORE.u_fe_port.u_prev_tag)
    8: `RP_UP_COPY(`RP_BD_CORE.u_fe_port.u_inframe)
    9: `RP_UP_COPY(`RP_BD_CFG.u_ctrl)
    10: `RP_UP_COPY(`RP_BD_CFG.u_ii)
    11: `RP_UP_COPY(`RP_BD_CFG.u_egress_periods)
    12: `RP_UP_COPY(`RP_BD_CFG.u_egress_step)
    13: `RP_UP_COPY(`RP_BD_CORE.u_sequencer.u_scrub)
    14: `RP_UP_COPY(`RP_BD_CORE.u_sequencer.u_slot)
    15: `RP_UP_COPY(`RP_BD_CFG.u_bank)
    default: `RP_UP_COPY(`RP_BD_CORE.u_array.u_alarm)
  endcase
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
      upset_tile_sync(tile, $urandom_range(0, 2));
      upset_count["tile sync copy"]++;
    end
  endcase
endtask
