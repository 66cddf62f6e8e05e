`define RP_BD_CORE dut.u_core
`define RP_BD_CFG `RP_BD_CORE.u_cfg_store
// BANK, the active bank, is a register of the swap control
`define RP_BD_BANK `RP_BD_CORE.u_seq_swap.u_swap_ctrl.u_bank
// Command strobes of the register file, one cycle wide
`define RP_BD_STROBE `RP_BD_CORE.u_regfile.u_strobe
`define RP_BD_GAIN(k) `RP_BD_CORE.u_fe_port.u_gain_table.u_ram.g_word[k].u_word.word_r
`define RP_BD_GOLDEN(k) `RP_BD_CORE.u_selftest.u_golden_table.u_ram.g_word[k].u_word.word_r
`define RP_BD_STATE `RP_BD_CORE.u_seq_swap.u_sequencer.o_state
`define RP_BD_SOFT_RESET `RP_BD_CORE.o_soft_reset
`define RP_BD_MEM(row, col) `RP_BD_CORE.u_array.g_row[row].g_col[col].u_tile.u_mem
`define RP_BD_TILE(row, col) `RP_BD_CORE.u_array.g_row[row].g_col[col].u_tile

// Counter array of rp_upset_mon, indexed by rp_reg_pkg::CNT_*
`define RP_BD_COUNTERS `RP_BD_CORE.u_upset_mon.count

// Case items of every tile, each expanding RP_BD_TILE_BODY(row, col) as it is defined at the use
`define RP_BD_EACH_TILE \
  0: `RP_BD_TILE_BODY(0, 0) \
  1: `RP_BD_TILE_BODY(0, 1) \
  2: `RP_BD_TILE_BODY(0, 2) \
  3: `RP_BD_TILE_BODY(0, 3) \
  4: `RP_BD_TILE_BODY(1, 0) \
  5: `RP_BD_TILE_BODY(1, 1) \
  6: `RP_BD_TILE_BODY(1, 2) \
  7: `RP_BD_TILE_BODY(1, 3) \
  8: `RP_BD_TILE_BODY(2, 0) \
  9: `RP_BD_TILE_BODY(2, 1) \
  10: `RP_BD_TILE_BODY(2, 2) \
  11: `RP_BD_TILE_BODY(2, 3) \
  12: `RP_BD_TILE_BODY(3, 0) \
  13: `RP_BD_TILE_BODY(3, 1) \
  14: `RP_BD_TILE_BODY(3, 2) \
  15: `RP_BD_TILE_BODY(3, 3)

`define RP_BD_TILE_WRITE(row, col) \
  if (weight) `RP_BD_MEM(row, col).u_wgt_ram.mem_r[addr] = word; \
  else `RP_BD_MEM(row, col).u_sched_ram.mem_r[addr] = word;
