// Concurrent checks that every frame leaving the egress starts one uplink packet with its tag.
module rp_uplink_fmt_sva
  import rp_pkg::*;
  import rp_reg_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_soft_reset,
    input logic                        i_frame_valid,
    input tag_t                        i_tag,
    input logic                        i_bank,
    input frame_flags_t                i_flags,
    input logic         [UPLINK_W-1:0] i_up_data,
    input logic                        i_up_first
);

  // A frame that meets a soft reset at the uplink input is dropped with the packets in flight
  logic frame_taken;

  assign frame_taken = i_frame_valid && !i_soft_reset;

  logic [15:0] low_header;

  always_comb begin
    low_header                     = '0;
    low_header[UPLINK_HEADER_BANK] = i_bank;
    low_header[$bits(i_flags)-1:0] = i_flags;
  end

  // ASSERTIONS
  a_header_follows_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frame_taken |=> i_up_first && (i_up_data[31:16] == {8'hA5, $past(
      i_tag
  )}));

  // Below the tag: zeros, the bank and the flags
  a_header_bank_and_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_taken |=> i_up_data[15:0] == $past(
      low_header
  ));

  a_header_only_for_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_up_first |-> $past(frame_taken));

endmodule

bind rp_uplink_fmt rp_uplink_fmt_sva u_uplink_fmt_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_soft_reset (i_soft_reset),
    .i_frame_valid(i_frame_valid),
    .i_tag        (i_frame.tag),
    .i_bank       (i_frame.bank),
    .i_flags      (i_frame.flags),
    .i_up_data    (o_up_data),
    .i_up_first   (o_up_first)
);
