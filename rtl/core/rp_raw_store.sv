// SECDED-protected raw-frame store: one encoded 160-bit input word per row, four rows per slot.
module rp_raw_store
  import rp_pkg::*;
#(
    parameter int SLOTS = 32,
    parameter int SLOT_W = $clog2(SLOTS),
    parameter int ROW_ADDR_W = SLOT_W + 2
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_wr_en,
    input  logic [     ROW_ADDR_W-1:0] i_wr_addr,
    input  logic [           FE_W-1:0] i_wr_data,
    input  logic [ecc_width(FE_W)-1:0] i_wr_check,
    input  logic                       i_rd_en,
    input  logic [     ROW_ADDR_W-1:0] i_rd_addr,
    output logic [           FE_W-1:0] o_rd_data,    // two cycles after i_rd_en, held to the next
    output logic                       o_rd_single,
    output logic                       o_rd_double
);

  localparam int ECC_W = ecc_width(FE_W);
  localparam int HAM_W = ECC_W - 1;
  localparam int BANKS = 3;
  localparam int RAM_DEPTH = 256;
  localparam int RAM_ADDR_W = 8;
  localparam int BANK_W[BANKS] = '{64, 64, 48};
  localparam int BANK_LSB[BANKS] = '{0, 64, 128};
  localparam int ROW_W = 176;  // data, check bits, seven spare bits

  typedef logic [ROW_W-1:0] row_t;

  if (FE_W + ECC_W > ROW_W || (1 << ROW_ADDR_W) > RAM_DEPTH) begin : g_size_check
    $error("rp_raw_store: %0d slots do not fit the macros", SLOTS);
  end

  // WRITE ROW
  row_t wr_row;

  assign wr_row = ROW_W'({i_wr_check, i_wr_data});

  // BANKS
  // Four rows per slot fill half of each 256-word macro, and the upper half is left unused.
  logic [RAM_ADDR_W-1:0] ram_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  row_t                  rd_row;  // spare bits are written 0 and never read
  /* verilator lint_on UNUSEDSIGNAL */

  assign ram_addr = RAM_ADDR_W'(i_wr_en ? i_wr_addr : i_rd_addr);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    rp_ram_sp #(
        .DEPTH (RAM_DEPTH),
        .ADDR_W(RAM_ADDR_W),
        .WIDTH (BANK_W[b])
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (i_wr_en | i_rd_en),
        .i_we   (i_wr_en),
        .i_addr (ram_addr),
        .i_wdata(wr_row[BANK_LSB[b]+:BANK_W[b]]),
        .i_wmask('1),
        .o_rdata(rd_row[BANK_LSB[b]+:BANK_W[b]])
    );
  end

  // SYNDROME STAGE
  // The syndrome of a row is registered in the cycle after its read, because the macro's
  // access time leaves no room for the whole decoder. The row itself stays in the macro's
  // output register, and the correction is applied on the way out.
  logic [ FE_W-1:0] rd_data;
  logic [ECC_W-1:0] rd_check;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ECC_W-1:0] rd_recheck;  // the overall bit is recomputed over the whole row below
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HAM_W-1:0] syndrome_r;
  logic             parity_err_r;
  logic             rd_pending_r;

  assign rd_data  = rd_row[FE_W-1:0];
  assign rd_check = rd_row[FE_W+:ECC_W];

  rp_secded_enc #(
      .DATA_W(FE_W)
  ) u_recheck (
      .i_data (rd_data),
      .o_check(rd_recheck)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pending_r <= 1'b0;
      syndrome_r   <= '0;
      parity_err_r <= 1'b0;
    end else begin
      rd_pending_r <= i_rd_en;
      if (rd_pending_r) begin
        syndrome_r   <= rd_check[HAM_W-1:0] ^ rd_recheck[HAM_W-1:0];
        parity_err_r <= (^rd_data) ^ (^rd_check);
      end
    end
  end

  // CORRECTION
  // The shared decoder is given an all-zero word with the registered syndrome as its check
  // bits, so its data output is the correction mask of the row held in the macros.
  logic [FE_W-1:0] fix_mask;
  logic [ECC_W-1:0] syndrome_code;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FE_W+ECC_W-1:0] unused_fix;
  /* verilator lint_on UNUSEDSIGNAL */

  assign syndrome_code = {parity_err_r ^ (^syndrome_r), syndrome_r};

  rp_secded_dec #(
      .DATA_W(FE_W)
  ) u_dec (
      .i_data    ('0),
      .i_check   (syndrome_code),
      .o_data    (fix_mask),
      .o_single  (o_rd_single),
      .o_double  (o_rd_double),
      .o_fix_mask(unused_fix)
  );

  assign o_rd_data = rd_data ^ fix_mask;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_access_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wr_en && i_rd_en));

`endif

endmodule
