// Triplicated control and datapath configuration registers with range-checked writes.
module rp_cfg_store
  import rp_pkg::*;
  import rp_reg_pkg::*;
#(
    parameter int II_MIN = II_MIN_DEFAULT
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_wr,
    input  reg_addr_t                 i_addr,
    input  reg_data_t                 i_wdata,
    input  seq_state_e                i_state,
    output reg_data_t                 o_rdata,        // cycle after i_addr
    output logic                      o_rhit,         // cycle after i_addr
    output logic                      o_refused,      // cycle after a refused write
    output cfg_t                      o_cfg,
    output link_cfg_t  [IN_LINKS-1:0] o_link_cfg,
    output logic       [        15:0] o_signature,
    output logic                      o_tmr_mismatch
);

  localparam int PERIODS_W = 3;
  localparam int SIGNATURE_W = 16;
  localparam int LINK_IDX_W = $clog2(IN_LINKS);

  // Reset setting of every link: pair l mod 8
  function automatic link_cfg_t [IN_LINKS-1:0] link_reset();
    link_cfg_t [IN_LINKS-1:0] links;
    for (int l = 0; l < IN_LINKS; l++) begin
      links[l].pair = PAIR_W'(l % PAIRS);
    end
    return links;
  endfunction

  localparam link_cfg_t [IN_LINKS-1:0] LINK_RESET = link_reset();

  // VOTED VALUES
  logic [CTRL_W-1:0] ctrl;
  ii_t ii;
  logic [PERIODS_W-1:0] egress_periods;
  step_t egress_step;
  logic bank;
  logic [SIGNATURE_W-1:0] signature;
  link_cfg_t [IN_LINKS-1:0] link_cfg;

  // WRITE DECODE
  logic sel_ctrl;
  logic sel_ii;
  logic sel_periods;
  logic sel_step;
  logic sel_bank;
  logic sel_sig_lo;
  logic sel_sig_hi;
  logic sel_link;
  logic [LINK_IDX_W-1:0] link_idx;
  logic in_config;

  assign sel_ctrl    = (i_addr == ADDR_CTRL);
  assign sel_ii      = (i_addr == ADDR_II);
  assign sel_periods = (i_addr == ADDR_EGRESS_PERIODS);
  assign sel_step    = (i_addr == ADDR_EGRESS_STEP);
  assign sel_bank    = (i_addr == ADDR_BANK);
  assign sel_sig_lo  = (i_addr == ADDR_SIGNATURE_LO);
  assign sel_sig_hi  = (i_addr == ADDR_SIGNATURE_HI);
  assign sel_link    = (i_addr >= ADDR_LINK_CFG_FIRST) && (i_addr <= ADDR_LINK_CFG_LAST);
  assign link_idx    = LINK_IDX_W'(i_addr - ADDR_LINK_CFG_FIRST);
  assign in_config   = (i_state == SEQ_CONFIG);

  // RANGE CHECKS
  logic ii_ok;
  logic periods_ok;
  logic step_ok;
  logic bank_ok;
  logic link_ok;

  assign ii_ok      = (32'(i_wdata) >= II_MIN) && (32'(i_wdata) <= II_MAX);
  assign periods_ok = (32'(i_wdata) <= EGRESS_PERIODS_MAX);
  assign step_ok    = (32'(i_wdata) + EGRESS_STEP_MARGIN <= 32'(ii));
  assign bank_ok    = (32'(i_wdata) < MEM_BANKS);
  assign link_ok    = (32'(i_wdata) < (1 << LINK_CFG_W));

  logic we_ctrl;
  logic we_ii;
  logic we_periods;
  logic we_step;
  logic we_bank;
  logic we_sig;
  logic we_link;
  logic refused_nxt;

  assign we_ctrl = i_wr & sel_ctrl;
  assign we_ii = i_wr & sel_ii & in_config & ii_ok;
  assign we_periods = i_wr & sel_periods & in_config & periods_ok;
  assign we_step = i_wr & sel_step & in_config & step_ok;
  assign we_bank = i_wr & sel_bank & in_config & bank_ok;
  assign we_sig = i_wr & (sel_sig_lo | sel_sig_hi);
  assign we_link = i_wr & sel_link & in_config & link_ok;
  assign refused_nxt = i_wr & ((sel_ii & ~we_ii) | (sel_periods & ~we_periods) | (sel_step & ~we_step) |
      (sel_bank & ~we_bank) | (sel_link & ~we_link));

  // REGISTERS
  // verilator lint_off PINCONNECTEMPTY
  // Only the voted value of these registers is used.
  logic mismatch_ctrl;
  logic mismatch_ii;
  logic mismatch_periods;
  logic mismatch_step;
  logic mismatch_bank;
  logic mismatch_sig;
  logic mismatch_link;
  logic [SIGNATURE_W-1:0] sig_nxt;
  link_cfg_t [IN_LINKS-1:0] link_cfg_nxt;

  rp_tmr_reg #(
      .WIDTH      (CTRL_W),
      .RESET_VALUE(CTRL_RESET[CTRL_W-1:0])
  ) u_ctrl (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (we_ctrl),
      .i_d       (i_wdata[CTRL_W-1:0]),
      .o_q       (ctrl),
      .o_copy    (),
      .o_mismatch(mismatch_ctrl)
  );

  rp_tmr_reg #(
      .WIDTH      (II_W),
      .RESET_VALUE(II_RESET[II_W-1:0])
  ) u_ii (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (we_ii),
      .i_d       (i_wdata[II_W-1:0]),
      .o_q       (ii),
      .o_copy    (),
      .o_mismatch(mismatch_ii)
  );

  rp_tmr_reg #(
      .WIDTH      (PERIODS_W),
      .RESET_VALUE(EGRESS_PERIODS_RESET[PERIODS_W-1:0])
  ) u_egress_periods (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (we_periods),
      .i_d       (i_wdata[PERIODS_W-1:0]),
      .o_q       (egress_periods),
      .o_copy    (),
      .o_mismatch(mismatch_periods)
  );

  rp_tmr_reg #(
      .WIDTH      (STEP_W),
      .RESET_VALUE(EGRESS_STEP_RESET[STEP_W-1:0])
  ) u_egress_step (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (we_step),
      .i_d       (i_wdata[STEP_W-1:0]),
      .o_q       (egress_step),
      .o_copy    (),
      .o_mismatch(mismatch_step)
  );

  rp_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(BANK_RESET[0])
  ) u_bank (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (we_bank),
      .i_d       (i_wdata[0]),
      .o_q       (bank),
      .o_copy    (),
      .o_mismatch(mismatch_bank)
  );

  always_comb begin
    sig_nxt = signature;
    if (sel_sig_lo) sig_nxt[REG_DATA_W-1:0] = i_wdata;
    if (sel_sig_hi) sig_nxt[SIGNATURE_W-1:REG_DATA_W] = i_wdata;
  end

  rp_tmr_reg #(
      .WIDTH      (SIGNATURE_W),
      .RESET_VALUE('0)
  ) u_signature (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (we_sig),
      .i_d       (sig_nxt),
      .o_q       (signature),
      .o_copy    (),
      .o_mismatch(mismatch_sig)
  );

  // One register holds every link setting, and a write replaces one field of it.
  always_comb begin
    link_cfg_nxt           = link_cfg;
    link_cfg_nxt[link_idx] = link_cfg_t'(i_wdata[LINK_CFG_W-1:0]);
  end

  rp_tmr_reg #(
      .WIDTH      ($bits(link_cfg)),
      .RESET_VALUE(LINK_RESET)
  ) u_link_cfg (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (we_link),
      .i_d       (link_cfg_nxt),
      .o_q       (link_cfg),
      .o_copy    (),
      .o_mismatch(mismatch_link)
  );

  // verilator lint_on PINCONNECTEMPTY

  // REFUSAL PULSE
  logic refused_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refused_r <= 1'b0;
    end else begin
      refused_r <= refused_nxt;
    end
  end

  assign o_refused = refused_r;

  // READ MUX
  // The answer for i_addr is registered, so the register file takes it one cycle later and no
  // address input reaches an output through logic. Read data and hit are single flops,
  // loaded every cycle, so an upset changes at most one answer.
  reg_data_t rdata;
  logic      rhit;
  reg_data_t rdata_r;
  logic      rhit_r;

  always_comb begin
    rdata = '0;
    if (sel_ctrl) rdata = REG_DATA_W'(ctrl);
    if (sel_ii) rdata = REG_DATA_W'(ii);
    if (sel_periods) rdata = REG_DATA_W'(egress_periods);
    if (sel_step) rdata = REG_DATA_W'(egress_step);
    if (sel_bank) rdata = REG_DATA_W'(bank);
    if (sel_sig_lo) rdata = signature[REG_DATA_W-1:0];
    if (sel_sig_hi) rdata = signature[SIGNATURE_W-1:REG_DATA_W];
    if (sel_link) rdata = REG_DATA_W'(link_cfg[link_idx]);
  end

  assign rhit = sel_ctrl | sel_ii | sel_periods | sel_step | sel_bank | sel_sig_lo | sel_sig_hi |
      sel_link;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
      rhit_r  <= 1'b0;
    end else begin
      rdata_r <= rdata;
      rhit_r  <= rhit;
    end
  end

  assign o_rdata = rdata_r;
  assign o_rhit = rhit_r;
  assign o_signature = signature;
  assign o_link_cfg = link_cfg;

  // OUTPUTS
  always_comb begin
    o_cfg                = '0;
    o_cfg.ii             = ii;
    o_cfg.egress_periods = egress_periods;
    o_cfg.egress_step    = egress_step;
    o_cfg.run_req        = ctrl[CTRL_RUN];
    o_cfg.latent_signed  = ctrl[CTRL_LATENT_SIGNED];
    o_cfg.bank           = bank;
  end

  assign o_tmr_mismatch = mismatch_ctrl | mismatch_ii | mismatch_periods | mismatch_step |
      mismatch_bank | mismatch_sig | mismatch_link;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ii_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) we_ii |=> (32'(ii) >= II_MIN) && (32'(ii) <= II_MAX));

  a_refused_keeps_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refused_nxt && !o_tmr_mismatch |=> $stable(
      {ii, egress_periods, egress_step, bank, link_cfg}
  ));

  a_datapath_only_in_config :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (we_ii | we_periods | we_step | we_bank | we_link) |-> in_config);
`endif

endmodule
