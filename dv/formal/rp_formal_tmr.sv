// Formal harness of the triplicated register under one upset of one copy bit.
module rp_formal_tmr #(
    parameter int WIDTH = 4,
    parameter logic [WIDTH-1:0] RESET_VALUE = 4'b1010,
    parameter int UPSET_W = 4
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_en,
    input logic [  WIDTH-1:0] i_d,
    input logic [UPSET_W-1:0] upset_sel
);

  logic [WIDTH-1:0]            q;
  logic [      2:0][WIDTH-1:0] copy;
  logic                        mismatch;

  rp_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (i_en),
      .i_d       (i_d),
      .o_q       (q),
      .o_copy    (copy),
      .o_mismatch(mismatch)
  );

  // REFERENCE REGISTER
  logic             first_r = 1'b1;
  logic             upset_seen_r = 1'b0;
  logic [WIDTH-1:0] expected_r = '0;

  always_ff @(posedge i_clk) begin
    first_r      <= 1'b0;
    upset_seen_r <= upset_seen_r || (upset_sel != '0);
    if (!i_rst_n) begin
      expected_r <= RESET_VALUE;
    end else if (i_en) begin
      expected_r <= i_d;
    end
  end

  // Reset may come again at any time, and the upset may fall in it.
  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    if (upset_seen_r) begin
      assume (upset_sel == '0);
    end
    assume (upset_sel <= UPSET_W'(3 * WIDTH));
  end

  // ASSERTIONS
  logic [3:0] wrong_bits;

  always_comb begin
    wrong_bits = '0;
    for (int c = 0; c < 3; c++) begin
      for (int b = 0; b < WIDTH; b++) begin
        wrong_bits = wrong_bits + 4'(copy[c][b] != expected_r[b]);
      end
    end
  end

  always_comb begin
    if (!first_r) begin
      assert (q == expected_r);
      assert (wrong_bits == 4'(upset_sel != '0));
      assert (mismatch == (upset_sel != '0));
    end
  end

endmodule
