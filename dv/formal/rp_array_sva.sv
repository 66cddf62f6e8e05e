// Concurrent checks that the tile step counters of the array run in lockstep with the syncs.
module rp_array_sva
  import rp_pkg::*;
#(
    parameter int TILE_COUNT = 16
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input tmr_bit_t                  i_sync_start,
    input tmr_bit_t                  i_sync_period,
    input step_t    [TILE_COUNT-1:0] i_tile_step,
    input logic     [TILE_COUNT-1:0] i_tile_running
);

  logic start;
  logic period;

  assign start  = (i_sync_start[0] & i_sync_start[1]) | (i_sync_start[1] & i_sync_start[2]) |
                  (i_sync_start[0] & i_sync_start[2]);
  assign period = (i_sync_period[0] & i_sync_period[1]) | (i_sync_period[1] & i_sync_period[2]) |
                  (i_sync_period[0] & i_sync_period[2]);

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

endmodule

bind rp_array rp_array_sva #(
    .TILE_COUNT(TILE_COUNT)
) u_array_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_sync_start  (i_sync_start),
    .i_sync_period (i_sync_period),
    .i_tile_step   (tile_step),
    .i_tile_running(tile_running)
);
