// Single-port SRAM with a write bit mask and a registered read port.
module rp_ram_sp #(
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6,
    parameter int WIDTH  = 64
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef RP_SRAM_MACRO
  // MACRO
  RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
      .A_CLK      (i_clk),
      .A_MEN      (i_en),
      .A_WEN      (i_we),
      .A_REN      (~i_we),
      .A_ADDR     (i_addr),
      .A_DIN      (i_wdata),
      .A_DLY      (1'b1),
      .A_DOUT     (o_rdata),
      .A_BM       (i_wmask),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0)
  );
`else
  // MODEL
  // The read register holds across writes and idle cycles, as the macro does.
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= (mem_r[i_addr] & ~i_wmask) | (i_wdata & i_wmask);
      end else begin
        rdata_r <= mem_r[i_addr];
      end
    end
  end

  assign o_rdata = rdata_r;
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  a_addr_in_range :
  assert property (@(posedge i_clk) i_en |-> 32'(i_addr) < DEPTH);
`endif

endmodule
