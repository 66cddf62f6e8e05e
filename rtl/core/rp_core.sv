// Front end, sequencer, array, configuration and egress shared by both variants.
module rp_core
  import rp_pkg::*;
  import rp_reg_pkg::*;
#(
    parameter int   II_MIN  = II_MIN_DEFAULT,
    parameter logic VARIANT = 1'b0
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic          [       FE_W-1:0] i_fe_cells,
    input  logic                            i_fe_strobe,
    input  logic          [      TAG_W-1:0] i_fe_tag,
    input  logic                            i_scl,
    input  logic                            i_sda,
    output logic                            o_sda_oe,
    input  logic          [I2C_STRAP_W-1:0] i_i2c_addr,
    output logic                            o_frame_valid,
    output latent_frame_t                   o_frame,
    output logic                            o_raw_valid,
    output logic          [       FE_W-1:0] o_raw_word,
    output logic          [            1:0] o_raw_idx,
    output logic                            o_soft_reset,
    output logic          [            1:0] o_latent_signed,     // sign mode of each bank
    output logic                            o_host_bank,
    output logic                            o_active_bank,
    output logic                            o_swap_busy,
    output logic                            o_var_wr,
    output logic                            o_var_rd,
    output reg_addr_t                       o_var_addr,
    output reg_data_t                       o_var_wdata,
    input  reg_data_t                       i_var_rdata,
    input  logic                            i_var_rhit,
    input  logic                            i_var_tmr_mismatch,
    input  logic                            i_var_refused,
    input  logic          [            1:0] i_var_bank_wr,
    output logic                            o_alarm
);

  localparam int STOP_SEEN_LAT = 3;  // soft-reset stop to its lockstep report from the array
  localparam int FAR_S_FIRST = LINK_S_FIRST - NEAR_LINKS;  // S links among the far links

  // CONFIGURATION
  cfg_t                                          cfg;
  bank_cfg_t  [            1:0]                  bank_cfg;
  link_cfg_t  [            1:0][   IN_LINKS-1:0] link_cfg;
  seq_state_e                                    state;
  logic       [            1:0][SIGNATURE_W-1:0] signature;
  logic       [            1:0]                  cfg_bank_wr;

  // SWAP
  logic                                          active_bank;
  logic                                          swap_busy;
  logic                                          swap_refused;
  reg_data_t                                     swap_rdata;
  logic                                          swap_rhit;
  logic                                          swap_req;
  logic                                          swap_fault_clr;
  logic       [            1:0]                  mem_bank_wr;
  logic                                          mem_busy;
  logic                                          swap_tmr_mismatch;

  // FRONT END TO SEQUENCER
  logic                                          accept;
  tag_t                                          accept_tag;
  logic                                          tag_gap;
  logic                                          missing;
  logic                                          strobe;
  logic                                          inframe;
  logic                                          dropped;
  logic                                          expect_strobe;
  logic                                          golden_slot;
  logic                                          displaced;

  // EDGE AND EGRESS LINKS
  logic       [   IN_LINKS-1:0]                  edge_valid;
  link_t      [   IN_LINKS-1:0]                  edge_data;
  logic       [  FAR_LINKS-1:0]                  far_valid;
  link_t      [  FAR_LINKS-1:0]                  far_data;
  logic       [       ROWS-1:0]                  egress_valid;
  link_t      [       ROWS-1:0]                  egress_data;

  // SYNC AND TOKENS
  tmr_bit_t                                      sync_start;
  tmr_bit_t                                      sync_stop;
  tmr_bit_t                                      sync_period;
  maint_t     [            2:0]                  sync_maint;
  mem_addr_t  [            2:0]                  sync_base;
  tmr_bit_t                                      maint_armed;
  tmr_bit_t                                      mem_req;
  logic       [            1:0]                  eg_cap;
  logic                                          tok_rd;
  token_t                                        token;

  // ARRAY EVENTS
  logic                                          array_alarm;
  logic                                          array_exec_ce;
  logic                                          array_scrub_ce;
  logic                                          array_scrub_ue;
  mem_addr_t                                     array_scrub_ue_addr;
  logic                                          array_scrub_ue_mem;
  logic       [  TILE_ID_W-1:0]                  array_scrub_ue_tile;
  logic                                          array_stuck;
  logic                                          array_lockstep_err;
  logic                                          array_tmr_mismatch;
  logic                                          init_done;
  logic                                          array_running;

  // MEMORY ACCESS
  mem_cmd_t   [            2:0]                  mem_cmd;  // three copies
  logic       [      MEM_W-1:0]                  mem_wdata;
  logic                                          mem_done;
  logic                                          mem_refused;
  logic       [      MEM_W-1:0]                  mem_rdata;
  logic                                          mem_ce;
  logic                                          mem_ue;
  logic                                          mem_allow;

  // GAIN TABLE ACCESS
  logic                                          gain_we;
  logic                                          gain_rd;
  logic       [            1:0]                  gain_idx;
  logic       [GAIN_WORD_W-1:0]                  gain_wdata;
  logic                                          gain_rdone;
  logic       [GAIN_WORD_W-1:0]                  gain_rdata;
  logic                                          gain_ce;
  logic                                          gain_ue;

  // GOLDEN FRAME
  logic                                          golden_we;
  logic                                          golden_rd;
  logic       [            1:0]                  golden_idx;
  logic       [       FE_W-1:0]                  golden_wdata;
  logic                                          golden_rdone;
  logic       [       FE_W-1:0]                  golden_rdata;
  logic                                          golden_ce;
  logic                                          golden_ue;
  logic                                          golden_take;
  logic       [       FE_W-1:0]                  golden_word;

  // SELF-TEST
  logic                                          selftest_cmd;
  logic                                          selftest_refused;
  logic                                          selftest_refused_sticky;
  logic                                          selftest_refused_clr;
  logic                                          selftest_pass;
  logic                                          selftest_fail;
  reg_data_t                                     selftest_rdata;
  logic                                          selftest_rhit;

  // HOST BUS
  logic                                          bus_wr;
  logic                                          bus_rd;
  reg_addr_t                                     bus_addr;
  reg_data_t                                     bus_wdata;
  reg_data_t                                     bus_rdata;
  logic                                          bus_ready;
  logic                                          reg_wr;
  logic                                          reg_rd;
  reg_addr_t                                     reg_addr;
  reg_data_t                                     reg_wdata;
  reg_data_t                                     cfg_rdata;
  logic                                          cfg_rhit;
  reg_data_t                                     mon_rdata;
  logic                                          mon_rhit;
  logic                                          cfg_refused;
  logic                                          refused_sticky;
  logic                                          alarm_clr;
  logic                                          refused_clr;
  logic                                          stuck_sticky;
  logic                                          stuck_clr;
  logic                                          soft_reset;
  logic                                          var_sel;

  // PROTECTION EVENTS
  logic                                          fe_tmr_mismatch;
  logic                                          seq_tmr_mismatch;
  logic                                          cfg_tmr_mismatch;
  logic                                          i2c_tmr_mismatch;
  logic                                          regs_tmr_mismatch;
  logic                                          selftest_tmr_mismatch;
  logic                                          egress_tmr_mismatch;
  logic                                          core_tmr_mismatch;

  // SLOW CONTROL
  rp_i2c_target u_i2c_target (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_scl         (i_scl),
      .i_sda         (i_sda),
      .i_addr_strap  (i_i2c_addr),
      .i_ready       (bus_ready),
      .o_sda_oe      (o_sda_oe),
      .o_bus_wr      (bus_wr),
      .o_bus_rd      (bus_rd),
      .o_bus_addr    (bus_addr),
      .o_bus_wdata   (bus_wdata),
      .i_bus_rdata   (bus_rdata),
      .o_tmr_mismatch(i2c_tmr_mismatch)
  );

  rp_regfile #(
      .VARIANT(reg_data_t'(VARIANT))
  ) u_regfile (
      .i_clk                    (i_clk),
      .i_rst_n                  (i_rst_n),
      .i_bus_wr                 (bus_wr),
      .i_bus_rd                 (bus_rd),
      .i_bus_addr               (bus_addr),
      .i_bus_wdata              (bus_wdata),
      .o_bus_rdata              (bus_rdata),
      .o_ready                  (bus_ready),
      .i_state                  (state),
      .i_init_done              (init_done),
      .i_mem_allow              (mem_allow & ~array_running),
      .i_shadow_allow           ((state == SEQ_RUN) & ~swap_busy),
      .i_active_bank            (active_bank),
      .i_swap_rdata             (swap_rdata),
      .i_swap_rhit              (swap_rhit),
      .o_swap_req               (swap_req),
      .o_swap_fault_clr         (swap_fault_clr),
      .o_mem_bank_wr            (mem_bank_wr),
      .o_mem_busy               (mem_busy),
      .o_reg_wr                 (reg_wr),
      .o_reg_rd                 (reg_rd),
      .o_reg_addr               (reg_addr),
      .o_reg_wdata              (reg_wdata),
      .i_cfg_rdata              (cfg_rdata),
      .i_cfg_rhit               (cfg_rhit),
      .i_mon_rdata              (mon_rdata),
      .i_mon_rhit               (mon_rhit),
      .i_selftest_rdata         (selftest_rdata),
      .i_selftest_rhit          (selftest_rhit),
      .i_var_rdata              (i_var_rdata),
      .i_var_rhit               (i_var_rhit & var_sel),
      .i_alarm                  (o_alarm),
      .i_refused_sticky         (refused_sticky),
      .i_stuck_sticky           (stuck_sticky),
      .i_selftest_refused_sticky(selftest_refused_sticky),
      .o_alarm_clr              (alarm_clr),
      .o_refused_clr            (refused_clr),
      .o_stuck_clr              (stuck_clr),
      .o_selftest_refused_clr   (selftest_refused_clr),
      .o_soft_reset             (soft_reset),
      .o_selftest_cmd           (selftest_cmd),
      .o_mem_cmd                (mem_cmd),
      .o_mem_wdata              (mem_wdata),
      .i_mem_done               (mem_done),
      .i_mem_refused            (mem_refused),
      .i_mem_rdata              (mem_rdata),
      .i_mem_ce                 (mem_ce),
      .i_mem_ue                 (mem_ue),
      .o_gain_we                (gain_we),
      .o_gain_rd                (gain_rd),
      .o_gain_idx               (gain_idx),
      .o_gain_wdata             (gain_wdata),
      .i_gain_rdone             (gain_rdone),
      .i_gain_rdata             (gain_rdata),
      .i_gain_ce                (gain_ce),
      .i_gain_ue                (gain_ue),
      .o_golden_we              (golden_we),
      .o_golden_rd              (golden_rd),
      .o_golden_idx             (golden_idx),
      .o_golden_wdata           (golden_wdata),
      .i_golden_rdone           (golden_rdone),
      .i_golden_rdata           (golden_rdata),
      .i_golden_ce              (golden_ce),
      .i_golden_ue              (golden_ue),
      .o_tmr_mismatch           (regs_tmr_mismatch)
  );

  // VARIANT REGISTER BUS
  assign var_sel       = (reg_addr >= ADDR_VAR_FIRST) && (reg_addr <= ADDR_VAR_LAST);
  assign o_var_wr      = reg_wr & var_sel;
  assign o_var_rd      = reg_rd & var_sel;
  assign o_var_addr    = reg_addr;
  assign o_var_wdata   = reg_wdata;
  assign o_soft_reset  = soft_reset;
  assign o_host_bank   = cfg.host_bank;
  assign o_active_bank = active_bank;
  assign o_swap_busy   = swap_busy;

  for (genvar b = 0; b < MEM_BANKS; b++) begin : g_sign
    assign o_latent_signed[b] = bank_cfg[b].latent_signed;
  end

  rp_cfg_store #(
      .II_MIN(II_MIN)
  ) u_cfg_store (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr          (reg_wr),
      .i_addr        (reg_addr),
      .i_wdata       (reg_wdata),
      .i_state       (state),
      .i_active_bank (active_bank),
      .i_swap_busy   (swap_busy),
      .o_rdata       (cfg_rdata),
      .o_rhit        (cfg_rhit),
      .o_refused     (cfg_refused),
      .o_cfg         (cfg),
      .o_bank_cfg    (bank_cfg),
      .o_link_cfg    (link_cfg),
      .o_signature   (signature),
      .o_bank_wr     (cfg_bank_wr),
      .o_tmr_mismatch(cfg_tmr_mismatch)
  );

  // LOCKSTEP MASK
  // The soft-reset stop reaches the tiles in the middle of a period, which the tiles report as
  // a lockstep error three cycles later. That one report is masked.
  logic [STOP_SEEN_LAT-1:0] stop_seen;
  logic                     stop_seen_mismatch;
  logic                     lockstep_err;

  /* verilator lint_off PINCONNECTEMPTY */
  rp_tmr_reg #(
      .WIDTH      (STOP_SEEN_LAT),
      .RESET_VALUE('0)
  ) u_stop_seen (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       ({stop_seen[STOP_SEEN_LAT-2:0], soft_reset}),
      .o_q       (stop_seen),
      .o_copy    (),
      .o_mismatch(stop_seen_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign lockstep_err = array_lockstep_err & ~stop_seen[STOP_SEEN_LAT-1];

  // UPSET MONITOR
  logic control_upset;
  logic ecc_corrected;
  logic ecc_uncorrected;

  assign core_tmr_mismatch = stop_seen_mismatch | selftest_tmr_mismatch | egress_tmr_mismatch |
      swap_tmr_mismatch;
  assign control_upset = fe_tmr_mismatch | seq_tmr_mismatch | array_tmr_mismatch |
      i2c_tmr_mismatch | regs_tmr_mismatch | core_tmr_mismatch | i_var_tmr_mismatch;
  assign ecc_corrected = array_exec_ce | array_scrub_ce | gain_ce | mem_ce | golden_ce;
  assign ecc_uncorrected = array_alarm | array_scrub_ue | gain_ue | mem_ue | golden_ue;

  // The monitor counts its own copy disagreements, so its mismatch output is not used here.
  /* verilator lint_off PINCONNECTEMPTY */
  rp_upset_mon u_upset_mon (
      .i_clk                    (i_clk),
      .i_rst_n                  (i_rst_n),
      .i_soft_reset             (soft_reset),
      .i_missing                (missing),
      .i_dropped                (dropped),
      .i_tag_error              (accept & tag_gap),
      .i_displaced              (displaced),
      .i_selftest_pass          (selftest_pass),
      .i_selftest_fail          (selftest_fail),
      .i_lockstep_err           (lockstep_err),
      .i_control_upset          (control_upset),
      .i_config_upset           (cfg_tmr_mismatch),
      .i_ecc_corrected          (ecc_corrected),
      .i_ecc_uncorrected        (ecc_uncorrected),
      .i_alarm_set              (array_alarm | lockstep_err),
      .i_alarm_clr              (alarm_clr),
      .i_refused_set            (cfg_refused | swap_refused | i_var_refused),
      .i_refused_clr            (refused_clr),
      .i_stuck_set              (array_stuck),
      .i_stuck_clr              (stuck_clr),
      .i_selftest_refused_set   (selftest_refused),
      .i_selftest_refused_clr   (selftest_refused_clr),
      .i_rd                     (reg_rd),
      .i_addr                   (reg_addr),
      .o_rdata                  (mon_rdata),
      .o_rhit                   (mon_rhit),
      .o_alarm                  (o_alarm),
      .o_refused_sticky         (refused_sticky),
      .o_stuck_sticky           (stuck_sticky),
      .o_selftest_refused_sticky(selftest_refused_sticky),
      .o_tmr_mismatch           ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // FRONT END
  rp_fe_port u_fe_port (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_soft_reset  (soft_reset),
      .i_fe_cells    (i_fe_cells),
      .i_fe_strobe   (i_fe_strobe),
      .i_fe_tag      (i_fe_tag),
      .i_state       (state),
      .i_expect      (expect_strobe),
      .i_golden_take (golden_take),
      .i_link_cfg    (link_cfg),
      .i_bank        (active_bank),
      .o_strobe      (strobe),
      .o_accept      (accept),
      .o_tag         (accept_tag),
      .o_tag_gap     (tag_gap),
      .o_missing     (missing),
      .o_inframe     (inframe),
      .o_dropped     (dropped),
      .o_golden_slot (golden_slot),
      .o_displaced   (displaced),
      .i_golden_word (golden_word),
      .o_edge_valid  (edge_valid[NEAR_LINKS-1:0]),
      .o_edge_data   (edge_data[NEAR_LINKS-1:0]),
      .o_far_valid   (far_valid),
      .o_far_data    (far_data),
      .o_raw_valid   (o_raw_valid),
      .o_raw_word    (o_raw_word),
      .o_raw_idx     (o_raw_idx),
      .i_gain_we     (gain_we),
      .i_gain_rd     (gain_rd),
      .i_gain_idx    (gain_idx),
      .i_gain_wdata  (gain_wdata),
      .o_gain_rdone  (gain_rdone),
      .o_gain_rdata  (gain_rdata),
      .o_gain_ce     (gain_ce),
      .o_gain_ue     (gain_ue),
      .o_tmr_mismatch(fe_tmr_mismatch)
  );

  // CORNER REGISTERS
  // The E and S links cross the array to reach its far edges. Each group is registered where
  // its route turns onto that edge (north-east corner for E, south-west for S).
  rp_edge_reg #(
      .LINKS(ROWS)
  ) u_edge_east (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_soft_reset(soft_reset),
      .i_link_valid(far_valid[FAR_S_FIRST-1:0]),
      .i_link_data (far_data[FAR_S_FIRST-1:0]),
      .o_link_valid(edge_valid[LINK_S_FIRST-1:LINK_E_FIRST]),
      .o_link_data (edge_data[LINK_S_FIRST-1:LINK_E_FIRST])
  );

  rp_edge_reg #(
      .LINKS(COLS)
  ) u_edge_south (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_soft_reset(soft_reset),
      .i_link_valid(far_valid[FAR_LINKS-1:FAR_S_FIRST]),
      .i_link_data (far_data[FAR_LINKS-1:FAR_S_FIRST]),
      .o_link_valid(edge_valid[IN_LINKS-1:LINK_S_FIRST]),
      .o_link_data (edge_data[IN_LINKS-1:LINK_S_FIRST])
  );

  // SELF-TEST
  rp_selftest u_selftest (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_soft_reset    (soft_reset),
      .i_start         (selftest_cmd),
      .i_state         (state),
      .i_expect        (expect_strobe),
      .i_signature     (signature),
      .i_frame_bank    (o_frame.bank),
      .o_take          (golden_take),
      .o_word          (golden_word),
      .i_frame_valid   (o_frame_valid),
      .i_frame_selftest(o_frame.flags.selftest),
      .i_frame_latent  (o_frame.latent),
      .i_host_we       (golden_we),
      .i_host_rd       (golden_rd),
      .i_host_idx      (golden_idx),
      .i_host_wdata    (golden_wdata),
      .o_host_rdone    (golden_rdone),
      .o_host_rdata    (golden_rdata),
      .o_ce            (golden_ce),
      .o_ue            (golden_ue),
      .o_refused       (selftest_refused),
      .o_pass          (selftest_pass),
      .o_fail          (selftest_fail),
      .i_addr          (reg_addr),
      .o_rdata         (selftest_rdata),
      .o_rhit          (selftest_rhit),
      .o_tmr_mismatch  (selftest_tmr_mismatch)
  );

  // SEQUENCER AND SWAP CONTROL
  // Memory zeroing is done when the sequencer leaves INIT.
  assign init_done = (state != SEQ_INIT);

  rp_seq_swap #(
      .II_MIN(II_MIN)
  ) u_seq_swap (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_soft_reset       (soft_reset),
      .i_cfg              (cfg),
      .i_bank_cfg         (bank_cfg),
      .i_strobe           (strobe),
      .i_accept           (accept),
      .i_tag              (accept_tag),
      .i_tag_gap          (tag_gap),
      .i_selftest         (golden_slot),
      .i_inframe          (inframe),
      .i_alarm            (array_alarm),
      .i_mem_req          (mem_req),
      .i_maint_armed      (maint_armed),
      .i_scrub_ue         (array_scrub_ue),
      .i_scrub_ue_addr    (array_scrub_ue_addr),
      .i_scrub_ue_mem     (array_scrub_ue_mem),
      .i_scrub_ue_tile    (array_scrub_ue_tile),
      .i_wr               (reg_wr),
      .i_addr             (reg_addr),
      .i_wdata            (reg_wdata),
      .i_swap_req         (swap_req),
      .i_fault_clr        (swap_fault_clr),
      .i_bank_wr          (cfg_bank_wr | mem_bank_wr | i_var_bank_wr),
      .i_mem_busy         (mem_busy),
      .o_state            (state),
      .o_expect           (expect_strobe),
      .o_sync_start       (sync_start),
      .o_sync_stop        (sync_stop),
      .o_sync_period      (sync_period),
      .o_sync_maint       (sync_maint),
      .o_sync_base        (sync_base),
      .o_eg_cap           (eg_cap),
      .o_tok_rd           (tok_rd),
      .o_token            (token),
      .o_mem_allow        (mem_allow),
      .o_bank             (active_bank),
      .o_swap_busy        (swap_busy),
      .o_bank_refused     (swap_refused),
      .o_rdata            (swap_rdata),
      .o_rhit             (swap_rhit),
      .o_seq_tmr_mismatch (seq_tmr_mismatch),
      .o_swap_tmr_mismatch(swap_tmr_mismatch)
  );

  // ARRAY
  rp_array #(
      .ROWS  (ROWS),
      .COLS  (COLS),
      .II_MIN(II_MIN)
  ) u_array (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_edge_valid   (edge_valid),
      .i_edge_data    (edge_data),
      .o_egress_valid (egress_valid),
      .o_egress_data  (egress_data),
      .i_sync_start   (sync_start),
      .i_sync_stop    (sync_stop),
      .i_sync_period  (sync_period),
      .i_sync_maint   (sync_maint),
      .i_sync_base    (sync_base),
      .i_ii           (cfg.ii),
      .i_mem_cmd      (mem_cmd),
      .i_mem_wdata    (mem_wdata),
      .o_mem_done     (mem_done),
      .o_mem_refused  (mem_refused),
      .o_mem_rdata    (mem_rdata),
      .o_mem_ce       (mem_ce),
      .o_mem_ue       (mem_ue),
      .o_alarm        (array_alarm),
      .o_exec_ce      (array_exec_ce),
      .o_scrub_ce     (array_scrub_ce),
      .o_scrub_ue     (array_scrub_ue),
      .o_scrub_ue_addr(array_scrub_ue_addr),
      .o_scrub_ue_mem (array_scrub_ue_mem),
      .o_scrub_ue_tile(array_scrub_ue_tile),
      .o_stuck        (array_stuck),
      .o_lockstep_err (array_lockstep_err),
      .o_maint_armed  (maint_armed),
      .o_mem_req      (mem_req),
      .o_tmr_mismatch (array_tmr_mismatch),
      .o_running      (array_running)
  );

  // EGRESS
  rp_egress u_egress (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_soft_reset  (soft_reset),
      .i_egress_valid(egress_valid),
      .i_egress_data (egress_data),
      .i_eg_cap      (eg_cap),
      .i_tok_rd      (tok_rd),
      .i_token       (token),
      .o_frame_valid (o_frame_valid),
      .o_frame       (o_frame),
      .o_tmr_mismatch(egress_tmr_mismatch)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_soft_reset_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) soft_reset |=> !soft_reset);

  a_no_frame_after_soft_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) soft_reset |=> !o_frame_valid);

  // Every tile input takes the same word in the same cycle, the E and S links included
  a_links_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) edge_valid == '0 || edge_valid == '1);
`endif

endmodule
