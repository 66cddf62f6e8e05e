// Single-port SRAM stand-in for formal whose read data is free in every cycle.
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

  (* anyseq *) logic [WIDTH-1:0] rdata;

  assign o_rdata = rdata;

endmodule
