// Concurrent checks that the tile steps and reads of the array run in lockstep with the syncs.
module rp_array_sva
  import rp_pkg::*;
#(
    parameter int TILE_ROWS = 4,
    parameter int TILE_COLS = 4,
    parameter int TILE_COUNT = TILE_ROWS * TILE_COLS
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input tmr_bit_t                   i_sync_start,
    input tmr_bit_t                   i_sync_period,
    input mem_addr_t [           2:0] i_sync_base,
    input step_t     [TILE_COUNT-1:0] i_tile_step,
    input logic      [TILE_COUNT-1:0] i_tile_running
);

  logic      start;
  logic      period;
  mem_addr_t base;

  assign start  = (i_sync_start[0] & i_sync_start[1]) | (i_sync_start[1] & i_sync_start[2]) |
                  (i_sync_start[0] & i_sync_start[2]);
  assign period = (i_sync_period[0] & i_sync_period[1]) | (i_sync_period[1] & i_sync_period[2]) |
                  (i_sync_period[0] & i_sync_period[2]);
  assign base   = (i_sync_base[0] & i_sync_base[1]) | (i_sync_base[1] & i_sync_base[2]) |
                  (i_sync_base[0] & i_sync_base[2]);

  // TILE READS
  // The read ports are taken from the tiles by name, because the array does not gather them.
  logic      [TILE_COUNT-1:0] tile_rd_en;
  mem_addr_t [TILE_COUNT-1:0] tile_rd_addr;

  for (genvar r = 0; r < TILE_ROWS; r++) begin : g_row_read
    for (genvar c = 0; c < TILE_COLS; c++) begin : g_col_read
      assign tile_rd_en[r*TILE_COLS+c]   = g_row[r].g_col[c].u_tile.rd_en;
      assign tile_rd_addr[r*TILE_COLS+c] = g_row[r].g_col[c].u_tile.rd_addr;
    end
  end

  // Base sent with the last start or period sync
  mem_addr_t period_base_r;
  mem_addr_t read_base;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_base_r <= '0;
    end else if (start || period) begin
      period_base_r <= base;
    end
  end

  assign read_base = (start || period) ? base : period_base_r;

  // ASSERTIONS
  a_steps_in_lockstep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tile_step == {TILE_COUNT{i_tile_step[0]}});

  a_running_in_lockstep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_tile_running == '0) || (&i_tile_running));

  // The tiles register the syncs once, so a running tile is at step 1 two cycles later.
  a_sync_reloads_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (start || period) ##1 i_tile_running[0] |=> i_tile_step[0] == step_t'(1));

  a_reads_in_lockstep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((tile_rd_en == '0) || (&tile_rd_en)) &&
      (!tile_rd_en[0] || (tile_rd_addr == {TILE_COUNT{tile_rd_addr[0]}})));

  // A read leaves a cycle ahead of its step, which is 0 after a sync and the step counter
  // otherwise.
  a_read_base_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tile_rd_en[0] |=> $past(tile_rd_addr[0]) == $past(read_base) +
      ($past(start || period) ? '0 : mem_addr_t'(i_tile_step[0])));

endmodule

bind rp_array rp_array_sva #(
    .TILE_ROWS(ROWS),
    .TILE_COLS(COLS)
) u_array_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_sync_start  (i_sync_start),
    .i_sync_period (i_sync_period),
    .i_sync_base   (i_sync_base),
    .i_tile_step   (tile_step),
    .i_tile_running(tile_running)
);
