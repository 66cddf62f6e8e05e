// Concurrent checks that every frame leaving the egress starts one uplink packet with its tag.
module rp_uplink_fmt_sva
  import rp_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_soft_reset,
    input logic                i_frame_valid,
    input tag_t                i_tag,
    input logic [UPLINK_W-1:0] i_up_data,
    input logic                i_up_first
);

  // A frame that meets a soft reset at the uplink input is dropped with the packets in flight
  logic frame_taken;

  assign frame_taken = i_frame_valid && !i_soft_reset;

  // ASSERTIONS
  a_header_follows_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frame_taken |=> i_up_first && (i_up_data[31:16] == {8'hA5, $past(
      i_tag
  )}));

  a_header_only_for_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_up_first |-> $past(frame_taken));

endmodule

bind rp_uplink_fmt rp_uplink_fmt_sva u_uplink_fmt_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_soft_reset (i_soft_reset),
    .i_frame_valid(i_frame_valid),
    .i_tag        (i_frame.tag),
    .i_up_data    (o_up_data),
    .i_up_first   (o_up_first)
);
