// Serializer of a latent frame into the five-word uplink packet.
module rp_uplink_fmt
  import rp_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_soft_reset,
    input  logic                         i_frame_valid,
    input  latent_frame_t                i_frame,
    output logic          [UPLINK_W-1:0] o_up_data,
    output logic                         o_up_valid,
    output logic                         o_up_first
);

  localparam int UP_W = 32;
  localparam int LATENT_WORDS = LATENTS * ACT_W / UP_W;
  localparam int COUNT_W = $clog2(LATENT_WORDS + 1);
  localparam logic [7:0] HEADER_MARK = 8'hA5;
  localparam int FLAGS_W = $bits(frame_flags_t);

  typedef logic [UP_W-1:0] up_word_t;

  // HEADER
  up_word_t header;

  assign header = {HEADER_MARK, i_frame.tag, {(UP_W - 16 - FLAGS_W) {1'b0}}, i_frame.flags};

  // LATENT WORDS
  // The latent words wait in a shift register and leave lowest first.
  up_word_t [LATENT_WORDS-1:0] pending_r;
  up_word_t [LATENT_WORDS-1:0] pending_nxt;
  logic     [     COUNT_W-1:0] count_r;  // latent words still to send
  logic     [     COUNT_W-1:0] count_nxt;
  up_word_t                    data_r;
  up_word_t                    data_nxt;
  logic                        valid_r;
  logic                        valid_nxt;
  logic                        first_r;
  logic                        first_nxt;

  always_comb begin
    pending_nxt = pending_r;
    count_nxt   = count_r;
    data_nxt    = '0;
    valid_nxt   = 1'b0;
    first_nxt   = 1'b0;

    if (i_frame_valid) begin
      pending_nxt = i_frame.latent;
      count_nxt   = COUNT_W'(LATENT_WORDS);
      data_nxt    = header;
      valid_nxt   = 1'b1;
      first_nxt   = 1'b1;
    end else if (count_r != '0) begin
      pending_nxt = {up_word_t'(0), pending_r[LATENT_WORDS-1:1]};
      count_nxt   = count_r - COUNT_W'(1);
      data_nxt    = pending_r[0];
      valid_nxt   = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_reset) begin
      pending_r <= '0;
      count_r   <= '0;
      data_r    <= '0;
      valid_r   <= 1'b0;
      first_r   <= 1'b0;
    end else begin
      pending_r <= pending_nxt;
      count_r   <= count_nxt;
      data_r    <= data_nxt;
      valid_r   <= valid_nxt;
      first_r   <= first_nxt;
    end
  end

  assign o_up_data  = data_r;
  assign o_up_valid = valid_r;
  assign o_up_first = first_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_frame_not_in_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_valid |-> count_r == '0);

  a_first_is_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_up_first |-> o_up_valid);

  a_packet_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset)
      o_up_first |=> (o_up_valid && !o_up_first) [* LATENT_WORDS]);
`endif

endmodule
