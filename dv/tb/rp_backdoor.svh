`define RP_BD_CORE dut.u_core
`define RP_BD_CFG `RP_BD_CORE.u_cfg_store
`define RP_BD_GAIN(k) `RP_BD_CORE.u_fe_port.u_gain_table.u_ram.g_word[k].u_word.word_r
`define RP_BD_GOLDEN(k) `RP_BD_CORE.u_selftest.u_golden_table.u_ram.g_word[k].u_word.word_r
`define RP_BD_STATE `RP_BD_CORE.u_sequencer.o_state
`define RP_BD_SOFT_RESET `RP_BD_CORE.o_soft_reset
`define RP_BD_MEM(row, col) `RP_BD_CORE.u_array.g_row[row].g_col[col].u_tile.u_mem

// Counter array of rp_upset_mon, indexed by rp_reg_pkg::CNT_*
`define RP_BD_COUNTERS `RP_BD_CORE.u_upset_mon.count

`define RP_BD_TMR_WRITE(register, value) \
  begin \
    `RP_BD_CFG.register.copy0_r = value; \
    `RP_BD_CFG.register.copy1_r = value; \
    `RP_BD_CFG.register.copy2_r = value; \
  end

`define RP_BD_TILE_WRITE(row, col) \
  if (weight) `RP_BD_MEM(row, col).u_wgt_ram.mem_r[addr] = word; \
  else `RP_BD_MEM(row, col).u_sched_ram.mem_r[addr] = word;

`define RP_BD_TILE_READ(row, col) \
  word = weight ? `RP_BD_MEM(row, col).u_wgt_ram.mem_r[addr] : `RP_BD_MEM(row, col).u_sched_ram.mem_r[addr];

// CONFIGURATION REGISTERS
task automatic bd_write_ctrl(logic [7:0] value);
  `RP_BD_TMR_WRITE(u_ctrl, value)
endtask

task automatic bd_write_datapath(int ii, int egress_periods, int egress_step);
  `RP_BD_TMR_WRITE(u_ii, ii)
  `RP_BD_TMR_WRITE(u_egress_periods, egress_periods)
  `RP_BD_TMR_WRITE(u_egress_step, egress_step)
endtask

task automatic bd_write_links(link_cfg_t [IN_LINKS-1:0] links);
  `RP_BD_TMR_WRITE(u_link_cfg, links)
endtask

// GAIN TABLE
task automatic bd_write_gain(int k, logic [GAIN_CODE_W-1:0] code);
  case (k)
    0: `RP_BD_GAIN(0) = code;
    1: `RP_BD_GAIN(1) = code;
    2: `RP_BD_GAIN(2) = code;
    3: `RP_BD_GAIN(3) = code;
    default: $fatal(1, "no gain word %0d", k);
  endcase
endtask

function automatic logic [GAIN_CODE_W-1:0] bd_read_gain(int k);
  case (k)
    0: return `RP_BD_GAIN(0);
    1: return `RP_BD_GAIN(1);
    2: return `RP_BD_GAIN(2);
    3: return `RP_BD_GAIN(3);
    default: return 'x;
  endcase
endfunction

// GOLDEN FRAME TABLE
localparam int GOLDEN_CODE_W = 169;  // {check, data}, 160 data and 9 check bits

task automatic bd_write_golden(int k, logic [GOLDEN_CODE_W-1:0] code);
  case (k)
    0: `RP_BD_GOLDEN(0) = code;
    1: `RP_BD_GOLDEN(1) = code;
    2: `RP_BD_GOLDEN(2) = code;
    3: `RP_BD_GOLDEN(3) = code;
    default: $fatal(1, "no golden word %0d", k);
  endcase
endtask

function automatic logic [GOLDEN_CODE_W-1:0] bd_read_golden(int k);
  case (k)
    0: return `RP_BD_GOLDEN(0);
    1: return `RP_BD_GOLDEN(1);
    2: return `RP_BD_GOLDEN(2);
    3: return `RP_BD_GOLDEN(3);
    default: return 'x;
  endcase
endfunction

// TILE MEMORIES
// ADDR is a step of BANK, which is word BANK_DEPTH * BANK + ADDR of the memory. With the
// default bank 0, ADDR is the word address itself, 0 to MEM_DEPTH-1.
function automatic int bd_word(int bank, int addr);
  int word = BANK_DEPTH * bank + addr;
  if (bank < 0 || bank >= MEM_BANKS || addr < 0 || word >= MEM_DEPTH)
    $fatal(1, "FAIL: no tile memory word %0d of bank %0d", addr, bank);
  return word;
endfunction

task automatic bd_write_mem(int tile, bit weight, int addr, logic [63:0] word, int bank = 0);
  addr = bd_word(bank, addr);
  case (tile)
    0: `RP_BD_TILE_WRITE(0, 0)
    1: `RP_BD_TILE_WRITE(0, 1)
    2: `RP_BD_TILE_WRITE(0, 2)
    3: `RP_BD_TILE_WRITE(0, 3)
    4: `RP_BD_TILE_WRITE(1, 0)
    5: `RP_BD_TILE_WRITE(1, 1)
    6: `RP_BD_TILE_WRITE(1, 2)
    7: `RP_BD_TILE_WRITE(1, 3)
    8: `RP_BD_TILE_WRITE(2, 0)
    9: `RP_BD_TILE_WRITE(2, 1)
    10: `RP_BD_TILE_WRITE(2, 2)
    11: `RP_BD_TILE_WRITE(2, 3)
    12: `RP_BD_TILE_WRITE(3, 0)
    13: `RP_BD_TILE_WRITE(3, 1)
    14: `RP_BD_TILE_WRITE(3, 2)
    15: `RP_BD_TILE_WRITE(3, 3)
    default: $fatal(1, "no tile %0d", tile);
  endcase
endtask

function automatic logic [63:0] bd_read_mem(int tile, bit weight, int addr, int bank = 0);
  logic [63:0] word;
  addr = bd_word(bank, addr);
  case (tile)
    0: `RP_BD_TILE_READ(0, 0)
    1: `RP_BD_TILE_READ(0, 1)
    2: `RP_BD_TILE_READ(0, 2)
    3: `RP_BD_TILE_READ(0, 3)
    4: `RP_BD_TILE_READ(1, 0)
    5: `RP_BD_TILE_READ(1, 1)
    6: `RP_BD_TILE_READ(1, 2)
    7: `RP_BD_TILE_READ(1, 3)
    8: `RP_BD_TILE_READ(2, 0)
    9: `RP_BD_TILE_READ(2, 1)
    10: `RP_BD_TILE_READ(2, 2)
    11: `RP_BD_TILE_READ(2, 3)
    12: `RP_BD_TILE_READ(3, 0)
    13: `RP_BD_TILE_READ(3, 1)
    14: `RP_BD_TILE_READ(3, 2)
    15: `RP_BD_TILE_READ(3, 3)
    default: word = 'x;
  endcase
  return word;
endfunction

// SEQUENCER AND COUNTERS
function automatic logic [2:0] bd_state();
  return `RP_BD_STATE;
endfunction

function automatic bit bd_soft_reset();
  return `RP_BD_SOFT_RESET;
endfunction

function automatic int bd_counter(int index);
  return index >= 0 && index < COUNTERS ? int'(`RP_BD_COUNTERS[index]) : -1;
endfunction
