// SECDED configuration table with its own corrector, background scrub and write-back.
module rp_cfg_table
  import rp_pkg::*;
#(
    parameter int DATA_W = GAIN_WORD_W,
    parameter int WORDS  = FE_WORDS,
    parameter int IDX_W  = 2
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_frame_rd,
    input  logic [ IDX_W-1:0] i_frame_idx,
    input  logic              i_host_we,
    input  logic              i_host_rd,
    input  logic [ IDX_W-1:0] i_host_idx,
    input  logic [DATA_W-1:0] i_host_wdata,
    output logic              o_host_rvalid, // o_data holds the host word
    output logic [DATA_W-1:0] o_data,        // corrected, same cycle as the read
    output logic              o_frame_ue,    // the frame read found an uncorrectable word
    output logic              o_ce,
    output logic              o_ue
);

  localparam int ECC_W = ecc_width(DATA_W);
  localparam int CODE_W = DATA_W + ECC_W;
  localparam int SCRUB_W = 8;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [CODE_W-1:0] code_t;

  // HOST READ REQUEST
  // The host request comes from another layout unit, so it is registered before the table
  // read to keep the port delay off the corrector path. The word is read one cycle later.
  logic host_rd_r;
  idx_t host_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_rd_r  <= 1'b0;
      host_idx_r <= '0;
    end else begin
      host_rd_r <= i_host_rd;
      if (i_host_rd) host_idx_r <= i_host_idx;
    end
  end

  assign o_host_rvalid = host_rd_r;

  // SCRUB TIMER
  // A frame or host read has the corrector first, so a due scrub waits for a free cycle.
  logic [SCRUB_W-1:0] scrub_timer_r;
  logic               scrub_pending_r;
  idx_t               scrub_idx_r;
  logic               scrub_go;

  assign scrub_go = scrub_pending_r & ~i_frame_rd & ~host_rd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_timer_r   <= '0;
      scrub_pending_r <= 1'b0;
      scrub_idx_r     <= '0;
    end else begin
      scrub_timer_r <= scrub_timer_r + 1'b1;
      if (scrub_timer_r == '1) begin
        scrub_pending_r <= 1'b1;
      end else if (scrub_go) begin
        scrub_pending_r <= 1'b0;
      end
      if (scrub_go) begin
        scrub_idx_r <= scrub_idx_r + 1'b1;
      end
    end
  end

  // READ ARBITRATION
  idx_t dec_idx;
  logic dec_active;

  always_comb begin
    dec_idx = scrub_idx_r;
    if (host_rd_r) dec_idx = host_idx_r;
    if (i_frame_rd) dec_idx = i_frame_idx;
  end

  assign dec_active = i_frame_rd | host_rd_r | scrub_go;

  // DECODE
  code_t              dec_code;
  code_t              dec_fix_mask;
  logic  [DATA_W-1:0] dec_data;
  logic               dec_single;
  logic               dec_double;

  rp_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_data    (dec_code[DATA_W-1:0]),
      .i_check   (dec_code[CODE_W-1:DATA_W]),
      .o_data    (dec_data),
      .o_single  (dec_single),
      .o_double  (dec_double),
      .o_fix_mask(dec_fix_mask)
  );

  assign o_data     = dec_data;
  assign o_frame_ue = i_frame_rd & dec_double;

  // WRITE
  // Every read writes its word back through the corrector, so the clock gate and write
  // register enables do not wait for the syndrome. Without an error, or with an uncorrectable
  // one, the fix mask is zero and the word is written back unchanged.
  // The table has one write port, so a host write in the cycle of a write-back takes it and
  // the write-back is dropped. For the same word the host data is newer. For another word the
  // error stays until the next read or scrub of that word, which corrects it again.
  logic  [ECC_W-1:0] host_check;
  logic  [ECC_W-1:0] fixed_check;
  logic              wr_en;
  idx_t              wr_idx;
  code_t             wr_code;

  rp_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data (i_host_wdata),
      .o_check(host_check)
  );

  assign fixed_check = dec_code[CODE_W-1:DATA_W] ^ dec_fix_mask[CODE_W-1:DATA_W];
  assign wr_en       = i_host_we | dec_active;
  assign wr_idx      = i_host_we ? i_host_idx : dec_idx;
  assign wr_code     = i_host_we ? {host_check, i_host_wdata} : {fixed_check, dec_data};

  // STORAGE
  rp_latch_ram #(
      .DEPTH (WORDS),
      .ADDR_W(IDX_W),
      .WIDTH (CODE_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (wr_en),
      .i_waddr(wr_idx),
      .i_wdata(wr_code),
      .i_raddr(dec_idx),
      .o_rdata(dec_code)
  );

  // EVENTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ce <= 1'b0;
      o_ue <= 1'b0;
    end else begin
      o_ce <= dec_active & dec_single;
      o_ue <= dec_active & dec_double;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_frame_rd && host_rd_r));

  a_host_word_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_host_we || i_host_rd |-> 32'(i_host_idx) < WORDS);

  a_double_written_unchanged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_active && dec_double && !i_host_we |-> wr_code == dec_code);

  a_write_back_corrects :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_active && !i_host_we |-> wr_code == (dec_code ^ dec_fix_mask));

  a_events_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ce && o_ue));
`endif

endmodule
