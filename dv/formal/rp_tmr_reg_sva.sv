// Concurrent checks that one upset copy of a triplicated register is voted out and repaired.
module rp_tmr_reg_sva #(
    parameter int WIDTH = 1
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic [WIDTH-1:0]            i_q,
    input logic [WIDTH-1:0]            i_copy_nxt,
    input logic [      2:0][WIDTH-1:0] i_copy,
    input logic                        i_mismatch
);

  // ASSERTIONS
  // Testbench backdoor loads write all three copies at once, so the vote is compared with the
  // loaded value only while one copy is off.
  a_vote_unchanged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mismatch |-> i_q == $past(i_copy_nxt));

  a_copies_repaired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mismatch |=> !i_mismatch);

  a_one_copy_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mismatch |-> (i_copy[0] == i_copy[1]) || (i_copy[1] == i_copy[2]) ||
      (i_copy[0] == i_copy[2]));

endmodule

bind rp_tmr_reg rp_tmr_reg_sva #(
    .WIDTH(WIDTH)
) u_tmr_reg_sva (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_q       (o_q),
    .i_copy_nxt(copy_nxt),
    .i_copy    ({copy2_r, copy1_r, copy0_r}),
    .i_mismatch(o_mismatch)
);
