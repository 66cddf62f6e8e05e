// Triplicated control registers and the two banked copies of the network settings.
module rp_cfg_store
  import rp_pkg::*;
  import rp_reg_pkg::*;
#(
    parameter int II_MIN = II_MIN_DEFAULT
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_wr,
    input  reg_addr_t                         i_addr,
    input  reg_data_t                         i_wdata,
    input  seq_state_e                        i_state,
    input  logic                              i_active_bank,  // from the swap control unit
    input  logic                              i_swap_busy,    // a swap is pending or in progress
    output reg_data_t                         o_rdata,        // cycle after i_addr
    output logic                              o_rhit,         // cycle after i_addr
    output logic                              o_refused,      // cycle after a refused write
    output cfg_t                              o_cfg,          // ii, run_req, host_bank
    output bank_cfg_t  [1:0]                  o_bank_cfg,
    output link_cfg_t  [1:0][   IN_LINKS-1:0] o_link_cfg,
    output logic       [1:0][SIGNATURE_W-1:0] o_signature,
    output logic       [1:0]                  o_bank_wr,      // cycle after a taken banked write
    output logic                              o_tmr_mismatch
);

  localparam int LINK_IDX_W = $clog2(IN_LINKS);
  localparam int LINKS_W = IN_LINKS * LINK_CFG_W;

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
  logic run;
  ii_t ii;
  logic host_bank;
  bank_cfg_t [MEM_BANKS-1:0] bank_cfg;
  link_cfg_t [MEM_BANKS-1:0][IN_LINKS-1:0] link_cfg;
  logic [MEM_BANKS-1:0][SIGNATURE_W-1:0] signature;

  // WRITE DECODE
  logic sel_ctrl;
  logic sel_host_bank;
  logic sel_ii;
  logic sel_periods;
  logic sel_step;
  logic sel_sig_lo;
  logic sel_sig_hi;
  logic sel_prologue;
  logic sel_kernel;
  logic sel_source;
  logic sel_link;
  logic [LINK_IDX_W-1:0] link_idx;
  logic in_config;

  assign sel_ctrl      = (i_addr == ADDR_CTRL);
  assign sel_host_bank = (i_addr == ADDR_HOST_BANK);
  assign sel_ii        = (i_addr == ADDR_II);
  assign sel_periods   = (i_addr == ADDR_EGRESS_PERIODS);
  assign sel_step      = (i_addr == ADDR_EGRESS_STEP);
  assign sel_sig_lo    = (i_addr == ADDR_SIGNATURE_LO);
  assign sel_sig_hi    = (i_addr == ADDR_SIGNATURE_HI);
  assign sel_prologue  = (i_addr == ADDR_PROLOGUE);
  assign sel_kernel    = (i_addr == ADDR_KERNEL_ID);
  assign sel_source    = (i_addr == ADDR_SOURCE_ID);
  assign sel_link      = (i_addr >= ADDR_LINK_CFG_FIRST) && (i_addr <= ADDR_LINK_CFG_LAST);
  assign link_idx      = LINK_IDX_W'(i_addr - ADDR_LINK_CFG_FIRST);
  assign in_config     = (i_state == SEQ_CONFIG);

  // BANK RULES
  // The host reaches the copy of HOST_BANK. Network settings of the active copy are taken in
  // CONFIG only, CTRL bit 1 and SIGNATURE of the active copy in every state, and the shadow
  // copy takes nothing while a swap is pending or in progress.
  logic [MEM_BANKS-1:0] target;
  logic target_shadow;
  logic open_net;
  logic open_any;
  bank_cfg_t host_cfg;

  assign target        = MEM_BANKS'(1) << host_bank;
  assign target_shadow = (host_bank != i_active_bank);
  assign open_net      = target_shadow ? !i_swap_busy : in_config;
  assign open_any      = !(target_shadow && i_swap_busy);
  assign host_cfg      = bank_cfg[host_bank];

  // RANGE CHECKS
  logic ii_ok;
  logic periods_ok;
  logic step_ok;
  logic prologue_ok;
  logic host_bank_ok;
  logic link_ok;
  logic signed_changes;

  assign ii_ok          = (32'(i_wdata) >= II_MIN) && (32'(i_wdata) <= II_MAX);
  assign periods_ok     = (32'(i_wdata) <= EGRESS_PERIODS_MAX);
  assign step_ok        = (32'(i_wdata) + EGRESS_STEP_MARGIN <= 32'(ii));
  assign prologue_ok    = (32'(i_wdata) <= PROLOGUE_MAX);
  assign host_bank_ok   = (32'(i_wdata) < MEM_BANKS);
  assign link_ok        = (32'(i_wdata) < (1 << LINK_CFG_W));
  assign signed_changes = (i_wdata[CTRL_LATENT_SIGNED] != host_cfg.latent_signed);

  logic we_run;
  logic we_signed;
  logic we_host_bank;
  logic we_ii;
  logic we_periods;
  logic we_step;
  logic we_prologue;
  logic we_kernel;
  logic we_source;
  logic we_sig;
  logic we_link;
  logic we_banked;
  logic refused_nxt;
  logic [MEM_BANKS-1:0] bank_wr_nxt;

  assign we_run = i_wr & sel_ctrl;
  assign we_signed = i_wr & sel_ctrl & open_any;
  assign we_host_bank = i_wr & sel_host_bank & host_bank_ok;
  assign we_ii = i_wr & sel_ii & in_config & ii_ok;
  assign we_periods = i_wr & sel_periods & open_net & periods_ok;
  assign we_step = i_wr & sel_step & open_net & step_ok;
  assign we_prologue = i_wr & sel_prologue & open_net & prologue_ok;
  assign we_kernel = i_wr & sel_kernel & open_net;
  assign we_source = i_wr & sel_source & open_net;
  assign we_sig = i_wr & (sel_sig_lo | sel_sig_hi) & open_any;
  assign we_link = i_wr & sel_link & open_net & link_ok;

  // A CTRL write that leaves bit 1 as it was is neither a refusal nor a write to the bank.
  assign refused_nxt = i_wr & ((sel_ctrl & !open_any & signed_changes) |
      (sel_host_bank & ~we_host_bank) | (sel_ii & ~we_ii) | (sel_periods & ~we_periods) |
      (sel_step & ~we_step) | (sel_prologue & ~we_prologue) | (sel_kernel & ~we_kernel) |
      (sel_source & ~we_source) | ((sel_sig_lo | sel_sig_hi) & ~we_sig) | (sel_link & ~we_link));

  assign we_banked = (we_signed & signed_changes) | we_periods | we_step | we_prologue |
      we_kernel | we_source | we_sig | we_link;
  assign bank_wr_nxt = we_banked ? target : '0;

  // REGISTERS
  // verilator lint_off PINCONNECTEMPTY
  // Only the voted value of these registers is used.
  logic mismatch_run;
  logic mismatch_ii;
  logic mismatch_host_bank;
  logic mismatch_bank_wr;
  logic [MEM_BANKS-1:0] mismatch_bank;

  rp_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(CTRL_RESET[CTRL_RUN])
  ) u_run (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (we_run),
      .i_d       (i_wdata[CTRL_RUN]),
      .o_q       (run),
      .o_copy    (),
      .o_mismatch(mismatch_run)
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
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_host_bank (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (we_host_bank),
      .i_d       (i_wdata[0]),
      .o_q       (host_bank),
      .o_copy    (),
      .o_mismatch(mismatch_host_bank)
  );

  // The clean state of the swap control counts on this pulse, so it is triplicated as control.
  rp_tmr_reg #(
      .WIDTH(MEM_BANKS)
  ) u_bank_wr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (bank_wr_nxt),
      .o_q       (o_bank_wr),
      .o_copy    (),
      .o_mismatch(mismatch_bank_wr)
  );

  // BANKED COPIES
  for (genvar b = 0; b < MEM_BANKS; b++) begin : g_bank
    logic [EGRESS_PERIODS_W-1:0] egress_periods;
    step_t egress_step;
    logic latent_signed;
    logic [PROLOGUE_W-1:0] prologue;
    net_id_t kernel_id;
    net_id_t source_id;
    logic [SIGNATURE_W-1:0] sig_nxt;
    link_cfg_t [IN_LINKS-1:0] link_cfg_nxt;
    logic [7:0] mismatch;

    rp_tmr_reg #(
        .WIDTH      (1),
        .RESET_VALUE(CTRL_RESET[CTRL_LATENT_SIGNED])
    ) u_latent_signed (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_en      (we_signed & target[b]),
        .i_d       (i_wdata[CTRL_LATENT_SIGNED]),
        .o_q       (latent_signed),
        .o_copy    (),
        .o_mismatch(mismatch[0])
    );

    rp_tmr_reg #(
        .WIDTH      (EGRESS_PERIODS_W),
        .RESET_VALUE(EGRESS_PERIODS_RESET[EGRESS_PERIODS_W-1:0])
    ) u_egress_periods (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_en      (we_periods & target[b]),
        .i_d       (i_wdata[EGRESS_PERIODS_W-1:0]),
        .o_q       (egress_periods),
        .o_copy    (),
        .o_mismatch(mismatch[1])
    );

    rp_tmr_reg #(
        .WIDTH      (STEP_W),
        .RESET_VALUE(EGRESS_STEP_RESET[STEP_W-1:0])
    ) u_egress_step (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_en      (we_step & target[b]),
        .i_d       (i_wdata[STEP_W-1:0]),
        .o_q       (egress_step),
        .o_copy    (),
        .o_mismatch(mismatch[2])
    );

    rp_tmr_reg #(
        .WIDTH      (PROLOGUE_W),
        .RESET_VALUE('0)
    ) u_prologue (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_en      (we_prologue & target[b]),
        .i_d       (i_wdata[PROLOGUE_W-1:0]),
        .o_q       (prologue),
        .o_copy    (),
        .o_mismatch(mismatch[3])
    );

    rp_tmr_reg #(
        .WIDTH      (NET_ID_W),
        .RESET_VALUE('0)
    ) u_kernel_id (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_en      (we_kernel & target[b]),
        .i_d       (i_wdata[NET_ID_W-1:0]),
        .o_q       (kernel_id),
        .o_copy    (),
        .o_mismatch(mismatch[4])
    );

    rp_tmr_reg #(
        .WIDTH      (NET_ID_W),
        .RESET_VALUE('0)
    ) u_source_id (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_en      (we_source & target[b]),
        .i_d       (i_wdata[NET_ID_W-1:0]),
        .o_q       (source_id),
        .o_copy    (),
        .o_mismatch(mismatch[5])
    );

    always_comb begin
      sig_nxt = signature[b];
      if (sel_sig_lo) sig_nxt[REG_DATA_W-1:0] = i_wdata;
      if (sel_sig_hi) sig_nxt[SIGNATURE_W-1:REG_DATA_W] = i_wdata;
    end

    rp_tmr_reg #(
        .WIDTH      (SIGNATURE_W),
        .RESET_VALUE('0)
    ) u_signature (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_en      (we_sig & target[b]),
        .i_d       (sig_nxt),
        .o_q       (signature[b]),
        .o_copy    (),
        .o_mismatch(mismatch[6])
    );

    // One register holds every link setting of the bank, and a write replaces one field of it.
    always_comb begin
      link_cfg_nxt           = link_cfg[b];
      link_cfg_nxt[link_idx] = link_cfg_t'(i_wdata[LINK_CFG_W-1:0]);
    end

    rp_tmr_reg #(
        .WIDTH      (LINKS_W),
        .RESET_VALUE(LINK_RESET)
    ) u_link_cfg (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_en      (we_link & target[b]),
        .i_d       (link_cfg_nxt),
        .o_q       (link_cfg[b]),
        .o_copy    (),
        .o_mismatch(mismatch[7])
    );

    always_comb begin
      bank_cfg[b]                = '0;
      bank_cfg[b].egress_periods = egress_periods;
      bank_cfg[b].egress_step    = egress_step;
      bank_cfg[b].latent_signed  = latent_signed;
      bank_cfg[b].prologue       = prologue;
      bank_cfg[b].kernel_id      = kernel_id;
      bank_cfg[b].source_id      = source_id;
    end

    assign mismatch_bank[b] = |mismatch;
  end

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
  reg_data_t                   rdata;
  logic                        rhit;
  reg_data_t                   rdata_r;
  logic                        rhit_r;
  link_cfg_t [   IN_LINKS-1:0] host_links;
  logic      [SIGNATURE_W-1:0] host_signature;

  assign host_links     = link_cfg[host_bank];
  assign host_signature = signature[host_bank];

  always_comb begin
    rdata = '0;
    if (sel_ctrl) begin
      rdata[CTRL_RUN]           = run;
      rdata[CTRL_LATENT_SIGNED] = host_cfg.latent_signed;
    end
    if (sel_host_bank) rdata = REG_DATA_W'(host_bank);
    if (sel_ii) rdata = REG_DATA_W'(ii);
    if (sel_periods) rdata = REG_DATA_W'(host_cfg.egress_periods);
    if (sel_step) rdata = REG_DATA_W'(host_cfg.egress_step);
    if (sel_sig_lo) rdata = host_signature[REG_DATA_W-1:0];
    if (sel_sig_hi) rdata = host_signature[SIGNATURE_W-1:REG_DATA_W];
    if (sel_prologue) rdata = REG_DATA_W'(host_cfg.prologue);
    if (sel_kernel) rdata = REG_DATA_W'(host_cfg.kernel_id);
    if (sel_source) rdata = REG_DATA_W'(host_cfg.source_id);
    if (sel_link) rdata = REG_DATA_W'(host_links[link_idx]);
  end

  assign rhit = sel_ctrl | sel_host_bank | sel_ii | sel_periods | sel_step | sel_sig_lo |
      sel_sig_hi | sel_prologue | sel_kernel | sel_source | sel_link;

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
  assign o_rhit  = rhit_r;

  // OUTPUTS
  always_comb begin
    o_cfg           = '0;
    o_cfg.ii        = ii;
    o_cfg.run_req   = run;
    o_cfg.host_bank = host_bank;
  end

  assign o_bank_cfg = bank_cfg;
  assign o_link_cfg = link_cfg;
  assign o_signature = signature;
  assign o_tmr_mismatch = mismatch_run | mismatch_ii | mismatch_host_bank | mismatch_bank_wr |
      (|mismatch_bank);

  // ASSERTIONS
`ifndef SYNTHESIS
  logic we_net;

  assign we_net = we_periods | we_step | we_prologue | we_kernel | we_source | we_link;

  a_ii_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) we_ii |=> (32'(ii) >= II_MIN) && (32'(ii) <= II_MAX));

  a_prologue_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) we_prologue |=> (32'(host_cfg.prologue) <= PROLOGUE_MAX));

  a_refused_keeps_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refused_nxt && !o_tmr_mismatch |=> $stable(
      {ii, host_bank, bank_cfg, link_cfg, signature}
  ));

  a_ii_only_in_config :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) we_ii |-> in_config);

  a_active_net_only_in_config :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) we_net && !target_shadow |-> in_config);

  a_shadow_closed_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) target_shadow && i_swap_busy |-> !we_banked && !we_signed);

  a_bank_wr_one_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_bank_wr));

  for (genvar b = 0; b < MEM_BANKS; b++) begin : g_assert_bank
    a_other_copy_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !target[b] && !o_tmr_mismatch |=> $stable(
        {bank_cfg[b], link_cfg[b], signature[b]}
    ));
  end
`endif

endmodule
