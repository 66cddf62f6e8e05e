// Concurrent checks that every accepted frame is captured and read exactly at its latency.
module rp_sequencer_sva
  import rp_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_soft_reset,
    input cfg_t                         i_cfg,
    input bank_cfg_t  [            1:0] i_bank_cfg,
    input logic                         i_bank,
    input logic                         i_strobe,
    input logic                         i_accept,
    input tag_t                         i_tag,
    input seq_state_e                   i_state,
    input logic       [TOKEN_IDX_W-1:0] i_period,
    input logic       [TOKEN_IDX_W-1:0] i_read_idx,
    input logic       [            1:0] i_eg_cap,
    input logic                         i_tok_rd,
    input token_t                       i_token
);

  localparam int AGE_W = 10;  // holds II_MAX * EGRESS_PERIODS_MAX + II_MAX + START_LAT + ALARM_LAT

  typedef logic [TOKEN_IDX_W-1:0] token_idx_t;
  typedef logic [AGE_W-1:0] age_t;

  // SHADOW TOKENS
  // Each accepted frame gets an entry with its tag, bank and age in cycles, cleared by its
  // read. The front end presents an accepted frame a cycle after its classification, at age 2.
  // Its latency is that of its bank.
  age_t [       1:0] capture;
  age_t [       1:0] latency;
  logic              running;
  logic              read_valid;
  logic [TOKENS-1:0] shadow_valid_r;
  age_t [TOKENS-1:0] shadow_age_r;
  tag_t [TOKENS-1:0] shadow_tag_r;
  logic [TOKENS-1:0] shadow_bank_r;

  for (genvar b = 0; b < 2; b++) begin : g_latency
    assign capture[b] = AGE_W'(i_cfg.ii) * AGE_W'(i_bank_cfg[b].egress_periods) +
        AGE_W'(i_bank_cfg[b].egress_step) + AGE_W'(START_LAT - 1);
    assign latency[b] = capture[b] + AGE_W'(1 + ALARM_LAT);
  end

  assign running = (i_state == SEQ_RUN) || (i_state == SEQ_DRAIN);
  assign read_valid = i_tok_rd && i_token.valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_reset) begin
      shadow_valid_r <= '0;
    end else begin
      for (int i = 0; i < TOKENS; i++) begin
        if (shadow_age_r[i] != '1) shadow_age_r[i] <= shadow_age_r[i] + 1'b1;
      end
      if (read_valid) shadow_valid_r[i_read_idx] <= 1'b0;
      if (i_strobe && (i_state == SEQ_ARMED)) shadow_valid_r <= '0;
      if (i_accept) begin
        shadow_valid_r[i_period] <= 1'b1;
        shadow_age_r[i_period]   <= AGE_W'(2);
        shadow_tag_r[i_period]   <= i_tag;
        shadow_bank_r[i_period]  <= i_bank;
      end
    end
  end

  // ASSERTIONS
  a_read_of_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_valid |-> shadow_valid_r[i_read_idx] &&
      (shadow_age_r[i_read_idx] == latency[shadow_bank_r[i_read_idx]]) &&
      (i_token.tag == shadow_tag_r[i_read_idx]) && (i_token.bank == shadow_bank_r[i_read_idx]));

  for (genvar i = 0; i < TOKENS; i++) begin : g_token
    a_read_on_time :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        shadow_valid_r[i] && (shadow_age_r[i] == latency[shadow_bank_r[i]]) && !i_soft_reset |->
        read_valid && (i_read_idx == token_idx_t'(i)));

    a_never_late :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        shadow_valid_r[i] |-> shadow_age_r[i] <= latency[shadow_bank_r[i]]);

    a_first_capture :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        shadow_valid_r[i] && running && (shadow_age_r[i] == capture[shadow_bank_r[i]]) &&
        !i_soft_reset |->
        i_eg_cap[0]);

    a_second_capture :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        shadow_valid_r[i] && running && (shadow_age_r[i] == capture[shadow_bank_r[i]] + 1'b1) &&
        !i_soft_reset |->
        i_eg_cap[1]);
  end

endmodule

bind rp_sequencer rp_sequencer_sva u_sequencer_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_soft_reset(i_soft_reset),
    .i_cfg       (i_cfg),
    .i_bank_cfg  (i_bank_cfg),
    .i_bank      (i_bank),
    .i_strobe    (i_strobe),
    .i_accept    (i_accept),
    .i_tag       (i_tag),
    .i_state     (state),
    .i_period    (period),
    .i_read_idx  (read_idx),
    .i_eg_cap    (o_eg_cap),
    .i_tok_rd    (o_tok_rd),
    .i_token     (o_token)
);
