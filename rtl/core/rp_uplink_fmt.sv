// Serializer of a latent frame into the five-word uplink packet.
module rp_uplink_fmt
  import rp_pkg::*;
  import rp_reg_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_soft_reset,
    input  logic                         i_frame_valid,
    input  latent_frame_t                i_frame,
    output logic          [UPLINK_W-1:0] o_up_data,
    output logic                         o_up_valid,
    output logic                         o_up_first,
    output logic                         o_tmr_mismatch
);

  localparam int UP_W = 32;
  localparam int LATENT_WORDS = LATENTS * ACT_W / UP_W;
  localparam int COUNT_W = $clog2(LATENT_WORDS + 1);
  localparam int MARK_W = 8;
  localparam logic [MARK_W-1:0] HEADER_MARK = 8'hA5;
  localparam int FLAGS_W = $bits(frame_flags_t);

  typedef logic [UP_W-1:0] up_word_t;

  // HEADER
  up_word_t header;

  always_comb begin
    header                       = '0;
    header[UP_W-1-:MARK_W]       = HEADER_MARK;
    header[UP_W-MARK_W-1-:TAG_W] = i_frame.tag;
    header[UPLINK_HEADER_BANK]   = i_frame.bank;
    header[FLAGS_W-1:0]          = i_frame.flags;
  end

  // LATENT WORDS
  // The latent words wait in a shift register and leave lowest first.
  typedef struct packed {
    logic [COUNT_W-1:0] count;  // latent words still to send
    logic               valid;
    logic               first;
  } ctl_t;

  up_word_t [LATENT_WORDS-1:0] pending_r;
  up_word_t [LATENT_WORDS-1:0] pending_nxt;
  up_word_t                    data_r;
  up_word_t                    data_nxt;
  ctl_t                        ctl;
  ctl_t                        ctl_nxt;
  logic     [     COUNT_W-1:0] count_r;

  assign count_r = ctl.count;

  always_comb begin
    pending_nxt   = pending_r;
    data_nxt      = '0;
    ctl_nxt       = '0;
    ctl_nxt.count = count_r;

    if (i_frame_valid) begin
      pending_nxt   = i_frame.latent;
      data_nxt      = header;
      ctl_nxt.count = COUNT_W'(LATENT_WORDS);
      ctl_nxt.valid = 1'b1;
      ctl_nxt.first = 1'b1;
    end else if (count_r != '0) begin
      pending_nxt   = {up_word_t'(0), pending_r[LATENT_WORDS-1:1]};
      data_nxt      = pending_r[0];
      ctl_nxt.count = count_r - COUNT_W'(1);
      ctl_nxt.valid = 1'b1;
    end

    if (i_soft_reset) ctl_nxt = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_reset) begin
      pending_r <= '0;
      data_r    <= '0;
    end else begin
      pending_r <= pending_nxt;
      data_r    <= data_nxt;
    end
  end

  // PACKET CONTROL
  // The word count and the valid and first bits decide the packet framing, so they are
  // triplicated. The words themselves are datapath.
  // verilator lint_off PINCONNECTEMPTY
  rp_tmr_reg #(
      .WIDTH      ($bits(ctl_t)),
      .RESET_VALUE('0)
  ) u_ctl (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (ctl_nxt),
      .o_q       (ctl),
      .o_copy    (),
      .o_mismatch(o_tmr_mismatch)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_up_data  = data_r;
  assign o_up_valid = ctl.valid;
  assign o_up_first = ctl.first;

  // ASSERTIONS
  if (UPLINK_HEADER_BANK < FLAGS_W || UPLINK_HEADER_BANK >= UP_W - MARK_W - TAG_W) begin : g_bank_check
    $error("rp_uplink_fmt: the header bank bit overlaps the flags or the tag");
  end

`ifndef SYNTHESIS
  a_header_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset)
      i_frame_valid |=> o_up_data[UPLINK_HEADER_BANK] == $past(
      i_frame.bank
  ));

  a_frame_not_in_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_valid |-> count_r == '0);

  a_first_is_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_up_first |-> o_up_valid);

  a_packet_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset)
      o_up_first |=> (o_up_valid && !o_up_first) [* LATENT_WORDS]);
`endif

endmodule
