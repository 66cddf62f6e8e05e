// Word of level-sensitive latches, transparent while the gate is high.
module rp_latch #(
    parameter int WIDTH = 8
) (
    input  logic             i_gate,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

`ifdef RP_CELL_LIB
  // The latch with a reset pin is the smallest in the library, so it is used with the pin tied off.
  for (genvar b = 0; b < WIDTH; b++) begin : g_bit
    sg13g2_dlhrq_1 u_latch (
        .D      (i_d[b]),
        .GATE   (i_gate),
        .RESET_B(1'b1),
        .Q      (o_q[b])
    );
  end
`elsif SYNTHESIS
  logic [WIDTH-1:0] word_r;

  always_latch begin
    if (i_gate) word_r = i_d;
  end

  assign o_q = word_r;
`else
  // Simulation takes the word when the gate closes. A transparent model would pass the new
  // word to the logic that drives the write register within the same clock edge, before that
  // register samples it. Every flop still sees the same value, because the gate closes half a
  // cycle before the next rising edge.
  logic [WIDTH-1:0] word_r;

  always_ff @(negedge i_gate) begin
    word_r <= i_d;
  end

  assign o_q = word_r;
`endif

endmodule
