// Majority vote of three copies of a control word carried on separate wires.
module rp_vote3 #(
    parameter int WIDTH = 1
) (
    input  logic [      2:0][WIDTH-1:0] i_copy,
    output logic [WIDTH-1:0]            o_q,
    output logic                        o_mismatch
);

  assign o_q = (i_copy[0] & i_copy[1]) | (i_copy[1] & i_copy[2]) | (i_copy[0] & i_copy[2]);
  assign o_mismatch = |((i_copy[0] ^ i_copy[1]) | (i_copy[1] ^ i_copy[2]));

endmodule
