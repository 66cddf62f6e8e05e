// Sequencer and swap control, laid out as one unit.
module rp_seq_swap
  import rp_pkg::*;
  import rp_reg_pkg::*;
#(
    parameter int II_MIN = II_MIN_DEFAULT
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_soft_reset,
    input  cfg_t                       i_cfg,
    input  bank_cfg_t  [          1:0] i_bank_cfg,
    input  logic                       i_strobe,
    input  logic                       i_accept,
    input  tag_t                       i_tag,
    input  logic                       i_tag_gap,
    input  logic                       i_selftest,
    input  logic                       i_inframe,
    input  logic                       i_alarm,
    input  tmr_bit_t                   i_mem_req,
    input  tmr_bit_t                   i_maint_armed,
    input  logic                       i_scrub_ue,
    input  mem_addr_t                  i_scrub_ue_addr,
    input  logic                       i_scrub_ue_mem,
    input  logic       [TILE_ID_W-1:0] i_scrub_ue_tile,
    input  logic                       i_wr,
    input  reg_addr_t                  i_addr,
    input  reg_data_t                  i_wdata,
    input  logic                       i_swap_req,
    input  logic                       i_fault_clr,
    input  logic       [          1:0] i_bank_wr,
    input  logic                       i_mem_busy,
    output seq_state_e                 o_state,
    output logic                       o_expect,
    output tmr_bit_t                   o_sync_start,
    output tmr_bit_t                   o_sync_stop,
    output tmr_bit_t                   o_sync_period,
    output maint_t     [          2:0] o_sync_maint,
    output mem_addr_t  [          2:0] o_sync_base,
    output logic       [          1:0] o_eg_cap,
    output logic                       o_tok_rd,
    output token_t                     o_token,
    output logic                       o_mem_allow,
    output logic                       o_bank,              // active bank
    output logic                       o_swap_busy,
    output logic                       o_bank_refused,      // cycle after a refused BANK write
    output reg_data_t                  o_rdata,
    output logic                       o_rhit,
    output logic                       o_seq_tmr_mismatch,
    output logic                       o_swap_tmr_mismatch
);

  // BETWEEN THE TWO
  logic      period_start;
  logic      start;
  logic      tiles_stop;
  logic      scrub_advance;
  mem_addr_t base;
  logic      bank_fits;

  rp_sequencer #(
      .II_MIN(II_MIN)
  ) u_sequencer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_soft_reset   (i_soft_reset),
      .i_cfg          (i_cfg),
      .i_bank_cfg     (i_bank_cfg),
      .i_bank         (o_bank),
      .i_base         (base),
      .i_bank_fits    (bank_fits),
      .i_reg_wr       (i_wr),
      .i_strobe       (i_strobe),
      .i_accept       (i_accept),
      .i_tag          (i_tag),
      .i_tag_gap      (i_tag_gap),
      .i_selftest     (i_selftest),
      .i_inframe      (i_inframe),
      .i_alarm        (i_alarm),
      .i_mem_req      (i_mem_req),
      .i_maint_armed  (i_maint_armed),
      .o_state        (o_state),
      .o_expect       (o_expect),
      .o_sync_start   (o_sync_start),
      .o_sync_stop    (o_sync_stop),
      .o_sync_period  (o_sync_period),
      .o_sync_maint   (o_sync_maint),
      .o_sync_base    (o_sync_base),
      .o_eg_cap       (o_eg_cap),
      .o_tok_rd       (o_tok_rd),
      .o_token        (o_token),
      .o_mem_allow    (o_mem_allow),
      .o_period_start (period_start),
      .o_start        (start),
      .o_tiles_stop   (tiles_stop),
      .o_scrub_advance(scrub_advance),
      .o_tmr_mismatch (o_seq_tmr_mismatch)
  );

  rp_swap_ctrl u_swap_ctrl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_soft_reset   (i_soft_reset),
      .i_cfg          (i_cfg),
      .i_bank_cfg     (i_bank_cfg),
      .i_state        (o_state),
      .i_period_start (period_start),
      .i_start        (start),
      .i_tiles_stop   (tiles_stop),
      .i_scrub_advance(scrub_advance),
      .i_scrub_ue     (i_scrub_ue),
      .i_scrub_ue_addr(i_scrub_ue_addr),
      .i_scrub_ue_mem (i_scrub_ue_mem),
      .i_scrub_ue_tile(i_scrub_ue_tile),
      .i_wr           (i_wr),
      .i_addr         (i_addr),
      .i_wdata        (i_wdata),
      .i_swap_req     (i_swap_req),
      .i_fault_clr    (i_fault_clr),
      .i_bank_wr      (i_bank_wr),
      .i_mem_busy     (i_mem_busy),
      .o_bank         (o_bank),
      .o_base         (base),
      .o_bank_fits    (bank_fits),
      .o_busy         (o_swap_busy),
      .o_refused      (o_bank_refused),
      .o_rdata        (o_rdata),
      .o_rhit         (o_rhit),
      .o_tmr_mismatch (o_swap_tmr_mismatch)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic vote3(tmr_bit_t copies);
    return (copies[0] & copies[1]) | (copies[1] & copies[2]) | (copies[0] & copies[2]);
  endfunction

  logic      sync_period;
  logic      sync_start;
  mem_addr_t sync_base;

  assign sync_period = vote3(o_sync_period);
  assign sync_start  = vote3(o_sync_start);

  for (genvar i = 0; i < MEM_ADDR_W; i++) begin : g_base_vote
    assign sync_base[i] = vote3({o_sync_base[2][i], o_sync_base[1][i], o_sync_base[0][i]});
  end

  // Outside CONFIG the tiles see the new bank together with the period sync that takes it
  a_bank_moves_with_period_sync :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_bank != $past(
      o_bank
  )) && ($past(
      o_state
  ) != SEQ_CONFIG) && !$past(
      o_swap_tmr_mismatch
  ) |-> sync_period);

  // The base follows a BANK write a cycle late, so a start in the cycle after one would carry
  // the old bank. Only running syncs are checked.
  a_sync_base_in_active_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sync_period && !sync_start && !o_swap_tmr_mismatch && !$past(
      o_swap_tmr_mismatch
  ) |-> (sync_base[MEM_ADDR_W-1] == o_bank));

  // The swap checks lag the settings by a cycle, which only host writes far apart can hide.
  a_writes_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr |=> !i_wr);
`endif

endmodule
