// Triplicated register with a majority voter that rewrites all three copies every cycle.
module rp_tmr_reg #(
    parameter int WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_en,
    input  logic [WIDTH-1:0]            i_d,
    output logic [WIDTH-1:0]            o_q,
    output logic [      2:0][WIDTH-1:0] o_copy,
    output logic                        o_mismatch
);

  (* keep *)logic [WIDTH-1:0] copy0_r;
  (* keep *)logic [WIDTH-1:0] copy1_r;
  (* keep *)logic [WIDTH-1:0] copy2_r;
  logic [WIDTH-1:0] vote;
  logic [WIDTH-1:0] copy_nxt;

  assign vote     = (copy0_r & copy1_r) | (copy1_r & copy2_r) | (copy0_r & copy2_r);
  assign copy_nxt = i_en ? i_d : vote;

  // COPIES
  // One process per copy, each kept, because synthesis merges identical flops of one process.
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy0_r <= RESET_VALUE;
    end else begin
      copy0_r <= copy_nxt;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy1_r <= RESET_VALUE;
    end else begin
      copy1_r <= copy_nxt;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy2_r <= RESET_VALUE;
    end else begin
      copy2_r <= copy_nxt;
    end
  end

  assign o_q        = vote;
  assign o_copy     = {copy2_r, copy1_r, copy0_r};
  assign o_mismatch = |((copy0_r ^ copy1_r) | (copy1_r ^ copy2_r));

  // ASSERTIONS
`ifndef SYNTHESIS
  a_copies_agree_after_reset :
  assert property (@(posedge i_clk) $rose(
      i_rst_n
  ) |-> (copy0_r == copy1_r) && (copy1_r == copy2_r));
`endif

endmodule
