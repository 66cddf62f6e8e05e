// Capture of the latent bytes from the egress links and the registered outgoing frame.
module rp_egress
  import rp_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_soft_reset,
    input  logic          [ROWS-1:0] i_egress_valid,
    input  link_t         [ROWS-1:0] i_egress_data,
    input  logic          [     1:0] i_eg_cap,
    input  logic                     i_tok_rd,
    input  token_t                   i_token,
    output logic                     o_frame_valid,
    output latent_frame_t            o_frame,
    output logic                     o_tmr_mismatch
);

  localparam int CAPTURES = 2;
  localparam int LINK_BYTES = LINK_W / ACT_W;

  // LATENT CAPTURE
  // Capture c of link r holds latents 4r+2c (low byte) and 4r+2c+1 (high byte). An undriven
  // link is captured as zero. The captures double as the latents of the frame register. A read
  // of an invalid frame clears them, and no capture comes in the cycle after a read, when the
  // frame leaves.
  link_t [ROWS-1:0][CAPTURES-1:0] latent_r;
  link_t [ROWS-1:0][CAPTURES-1:0] latent_nxt;
  logic                           read_invalid;

  assign read_invalid = i_tok_rd & i_token.flags.invalid;

  always_comb begin
    latent_nxt = latent_r;
    for (int r = 0; r < ROWS; r++) begin
      for (int c = 0; c < CAPTURES; c++) begin
        if (i_eg_cap[c]) latent_nxt[r][c] = i_egress_valid[r] ? i_egress_data[r] : '0;
      end
    end
    if (read_invalid) latent_nxt = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latent_r <= '0;
    end else if (i_soft_reset) begin
      latent_r <= '0;
    end else begin
      latent_r <= latent_nxt;
    end
  end

  // FRAME REGISTER
  // The valid bit decides whether a packet or a decision is made, so it is triplicated. The
  // bank, tag and flags are datapath, loaded with every read.
  logic         read_valid;
  logic         frame_valid;
  logic         bank_r;
  tag_t         tag_r;
  frame_flags_t flags_r;

  assign read_valid = i_tok_rd & i_token.valid & ~i_soft_reset;

  // verilator lint_off PINCONNECTEMPTY
  rp_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_valid (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (read_valid),
      .o_q       (frame_valid),
      .o_copy    (),
      .o_mismatch(o_tmr_mismatch)
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge i_clk) begin
    if (i_tok_rd) begin
      bank_r  <= i_token.bank;
      tag_r   <= i_token.tag;
      flags_r <= i_token.flags;
    end
  end

  // FRAME
  logic [LATENTS-1:0][ACT_W-1:0] latent;

  always_comb begin
    latent = '0;
    for (int r = 0; r < ROWS; r++) begin
      for (int c = 0; c < CAPTURES; c++) begin
        for (int b = 0; b < LINK_BYTES; b++) begin
          latent[r*CAPTURES*LINK_BYTES+c*LINK_BYTES+b] = latent_r[r][c][b*ACT_W+:ACT_W];
        end
      end
    end
  end

  assign o_frame_valid  = frame_valid;
  assign o_frame.bank   = bank_r;
  assign o_frame.tag    = tag_r;
  assign o_frame.flags  = flags_r;
  assign o_frame.latent = latent;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_tok_rd_clear_of_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tok_rd |-> (i_eg_cap == '0) && ($past(
      i_eg_cap
  ) == '0));

  a_capture_clear_of_tok_rd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tok_rd |=> i_eg_cap == '0);

  a_one_capture_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&i_eg_cap));

  a_frame_one_cycle_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_frame_valid == $past(read_valid));

  a_frame_bank_of_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_frame_valid |-> o_frame.bank == $past(
      i_token.bank
  ));

  a_invalid_frame_has_zero_latents :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_frame_valid && o_frame.flags.invalid |-> o_frame.latent == '0);
`endif

endmodule
