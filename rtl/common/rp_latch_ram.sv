// Small latch array with a registered write port and an asynchronous read port.
module rp_latch_ram #(
    parameter int DEPTH  = 4,
    parameter int ADDR_W = 2,
    parameter int WIDTH  = 8
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // WRITE DATA REGISTER
  // A write of cycle t is held here from edge t+1 and enters the word latch while the gated
  // clock is high in the first half of cycle t+1. The latch closes at the falling edge, half a
  // cycle before this register can change, which gives the hold margin. A read in cycle t+1
  // already sees the new word, as with a flop.
  logic [WIDTH-1:0] wdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wdata_r <= '0;
    end else if (i_we) begin
      wdata_r <= i_wdata;
    end
  end

  // WORD GATES AND LATCHES
  // Reset opens every gate, so every word takes the cleared write register.
  logic [WIDTH-1:0] words[DEPTH];
  logic [DEPTH-1:0] word_en;

  for (genvar w = 0; w < DEPTH; w++) begin : g_word
    logic gclk;

    assign word_en[w] = ~i_rst_n | (i_we & (i_waddr == ADDR_W'(w)));

    rp_clk_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (word_en[w]),
        .i_test_en(1'b0),
        .o_gclk   (gclk)
    );

    rp_latch #(
        .WIDTH(WIDTH)
    ) u_word (
        .i_gate(gclk),
        .i_d   (wdata_r),
        .o_q   (words[w])
    );
  end

  assign o_rdata = words[i_raddr];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_waddr_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> 32'(i_waddr) < DEPTH);

  a_one_word_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(word_en));
`endif

endmodule
