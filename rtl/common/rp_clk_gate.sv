// Clock gate for wide enabled registers.
module rp_clk_gate (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_gclk
);

`ifdef RP_CELL_LIB
  sg13g2_lgcp_1 u_icg (
      .CLK (i_clk),
      .GATE(i_en | i_test_en),
      .GCLK(o_gclk)
  );
`else
  logic en_latch;

  always_latch begin
    if (!i_clk) en_latch = i_en | i_test_en;
  end

  assign o_gclk = i_clk & en_latch;
`endif

endmodule
