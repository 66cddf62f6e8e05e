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
  // Every single-port macro of the library has the same pins, so one instance text serves all.
  `define RP_RAM_SP_MACRO(name) \
  name u_macro ( \
      .A_CLK      (i_clk), \
      .A_MEN      (i_en), \
      .A_WEN      (i_we), \
      .A_REN      (~i_we), \
      .A_ADDR     (i_addr), \
      .A_DIN      (i_wdata), \
      .A_DLY      (1'b1), \
      .A_DOUT     (o_rdata), \
      .A_BM       (i_wmask), \
      .A_BIST_CLK (1'b0), \
      .A_BIST_EN  (1'b0), \
      .A_BIST_MEN (1'b0), \
      .A_BIST_WEN (1'b0), \
      .A_BIST_REN (1'b0), \
      .A_BIST_ADDR('0), \
      .A_BIST_DIN ('0), \
      .A_BIST_BM  ('0) \
  );

  if (DEPTH == 64 && WIDTH == 64) begin : g_64x64
    `RP_RAM_SP_MACRO(RM_IHPSG13_1P_64x64_c2_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 16) begin : g_256x16
    `RP_RAM_SP_MACRO(RM_IHPSG13_1P_256x16_c2_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 32) begin : g_256x32
    `RP_RAM_SP_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 48) begin : g_256x48
    `RP_RAM_SP_MACRO(RM_IHPSG13_1P_256x48_c2_bm_bist)
  end else if (DEPTH == 256 && WIDTH == 64) begin : g_256x64
    `RP_RAM_SP_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist)
  end else if (DEPTH == 512 && WIDTH == 16) begin : g_512x16
    `RP_RAM_SP_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist)
  end else if (DEPTH == 512 && WIDTH == 32) begin : g_512x32
    `RP_RAM_SP_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist)
  end else if (DEPTH == 512 && WIDTH == 64) begin : g_512x64
    `RP_RAM_SP_MACRO(RM_IHPSG13_1P_512x64_c2_bm_bist)
  end else if (DEPTH == 1024 && WIDTH == 8) begin : g_1024x8
    `RP_RAM_SP_MACRO(RM_IHPSG13_1P_1024x8_c2_bm_bist)
  end else if (DEPTH == 1024 && WIDTH == 16) begin : g_1024x16
    `RP_RAM_SP_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist)
  end else if (DEPTH == 1024 && WIDTH == 32) begin : g_1024x32
    `RP_RAM_SP_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist)
  end else if (DEPTH == 1024 && WIDTH == 64) begin : g_1024x64
    `RP_RAM_SP_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist)
  end else if (DEPTH == 2048 && WIDTH == 64) begin : g_2048x64
    `RP_RAM_SP_MACRO(RM_IHPSG13_1P_2048x64_c2_bm_bist)
  end else begin : g_no_macro
    $error("rp_ram_sp: no single-port macro of %0d x %0d bits", DEPTH, WIDTH);
  end

  `undef RP_RAM_SP_MACRO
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
