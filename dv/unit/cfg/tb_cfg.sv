// Unit testbench of the configuration store and the upset monitor.
module tb_cfg;

  // verilator lint_off WIDTHEXPAND
  // Every checked field is compared as a 32-bit number.
  import rp_pkg::*;
  import rp_reg_pkg::*;

  localparam int SEED = 32'h5eed_c0f6;
  localparam int RANDOM_WRITES = 3000;
  localparam int RANDOM_CYCLES = 4000;
  localparam reg_addr_t NOT_CFG[13] = '{
      16'h0000,
      16'h0003,
      16'h0004,
      16'h0007,
      16'h000B,
      16'h000E,
      16'h0010,
      16'h0025,
      16'h0029,
      16'h0044,
      16'h005F,
      16'h0070,
      16'h0102
  };
  localparam int II_CASES[4] = '{16, 32, 33, 64};
  localparam seq_state_e OTHER_STATES[5] = '{SEQ_INIT, SEQ_ARMED, SEQ_RUN, SEQ_DRAIN, SEQ_STOPPING};
  localparam int BANKS = 2;
  // Banked registers in upset order: LATENT_SIGNED, EGRESS_PERIODS, EGRESS_STEP, PROLOGUE,
  // KERNEL_ID, SOURCE_ID, SIGNATURE
  localparam int BANK_REGS = 7;
  localparam int CFG_REGS = 3 + BANKS * BANK_REGS;  // RUN, II, HOST_BANK, then each bank's copies
  localparam reg_addr_t BANK_REG_ADDR[BANK_REGS] = '{16'h0002, 16'h0009, 16'h000A, 16'h0026,
                                                     16'h0027, 16'h0028, 16'h000C};
  localparam reg_addr_t STORE_FIRST[10] = '{16'h0002, 16'h0006, 16'h0008, 16'h0009, 16'h000A,
                                            16'h000C, 16'h000D, 16'h0026, 16'h0027, 16'h0028};
  localparam int STORE_ADDRS = 10 + IN_LINKS;  // then LINK_CFG

  logic clk;
  logic rst_n = 1'b0;

  initial clk = 1'b0;

  always #100 clk = ~clk;

  // STIMULUS
  logic wr = 1'b0;
  reg_addr_t addr = '0;
  reg_data_t wdata = '0;
  seq_state_e state = SEQ_INIT;
  logic active_bank = 1'b0;
  logic swap_busy = 1'b0;
  logic [COUNTERS-1:0] events = '0;
  logic alarm_set = 1'b0;
  logic alarm_clr = 1'b0;
  logic refused_set = 1'b0;
  logic refused_clr = 1'b0;
  logic [2:0] frame_events = '0;  // self-test pass, self-test fail, displaced
  logic soft_reset = 1'b0;

  // DUT OUTPUTS
  reg_data_t cfg_rdata;
  logic cfg_rhit;
  logic cfg_refused;
  cfg_t cfg;
  bank_cfg_t [BANKS-1:0] bank_cfg;
  link_cfg_t [BANKS-1:0][IN_LINKS-1:0] link_cfg;
  logic [BANKS-1:0][SIGNATURE_W-1:0] signature;
  logic [BANKS-1:0] bank_wr;
  logic cfg_mismatch;
  reg_data_t mon_rdata;
  logic mon_rhit;
  logic alarm;
  logic refused_sticky;
  logic mon_mismatch;

  rp_cfg_store u_cfg (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_wr          (wr),
      .i_addr        (addr),
      .i_wdata       (wdata),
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
      .o_bank_wr     (bank_wr),
      .o_tmr_mismatch(cfg_mismatch)
  );

  // The store's mismatch and refusal feed the monitor as they do in the core.
  rp_upset_mon u_mon (
      .i_clk                    (clk),
      .i_rst_n                  (rst_n),
      .i_soft_reset             (soft_reset),
      .i_missing                (events[CNT_MISSING]),
      .i_dropped                (events[CNT_DROPPED]),
      .i_tag_error              (events[CNT_TAG_ERRORS]),
      .i_displaced              (frame_events[2]),
      .i_selftest_pass          (frame_events[0]),
      .i_selftest_fail          (frame_events[1]),
      .i_lockstep_err           (events[CNT_LOCKSTEP_ERRORS]),
      .i_control_upset          (events[CNT_CONTROL_UPSETS]),
      .i_config_upset           (events[CNT_CONFIG_UPSETS] | cfg_mismatch),
      .i_ecc_corrected          (events[CNT_ECC_CORRECTED]),
      .i_ecc_uncorrected        (events[CNT_ECC_UNCORRECTED]),
      .i_alarm_set              (alarm_set),
      .i_alarm_clr              (alarm_clr),
      .i_refused_set            (refused_set | cfg_refused),
      .i_refused_clr            (refused_clr),
      .i_stuck_set              (1'b0),
      .i_stuck_clr              (1'b0),
      .i_selftest_refused_set   (1'b0),
      .i_selftest_refused_clr   (1'b0),
      .i_rd                     (1'b0),
      .i_addr                   (addr),
      .o_rdata                  (mon_rdata),
      .o_rhit                   (mon_rhit),
      .o_alarm                  (alarm),
      .o_refused_sticky         (refused_sticky),
      .o_stuck_sticky           (),
      .o_selftest_refused_sticky(),
      .o_tmr_mismatch           (mon_mismatch)
  );

  // REFERENCE MODEL
  // Register table values: RUN and II one copy (II 16 to 64), HOST_BANK 0 to 1, and per bank
  // LATENT_SIGNED, EGRESS_PERIODS 0 to 6, EGRESS_STEP 0 to II-3, PROLOGUE 0 to 7, KERNEL_ID and
  // SOURCE_ID any byte, SIGNATURE and LINK_CFG 0 to 7. The banked rules follow the table of the
  // active and shadow copy.
  int unsigned m_run;
  int unsigned m_ii;
  int unsigned m_host_bank;
  int unsigned m_signed[BANKS];
  int unsigned m_periods[BANKS];
  int unsigned m_step[BANKS];
  int unsigned m_prologue[BANKS];
  int unsigned m_kernel[BANKS];
  int unsigned m_source[BANKS];
  int unsigned m_sig[BANKS];
  int unsigned m_link[BANKS][IN_LINKS];  // pair in bits 2:0
  bit [BANKS-1:0] m_bank_wr;
  int unsigned m_count[COUNTERS];
  int unsigned m_frame_count[3];
  bit m_alarm;
  bit m_refused;
  bit m_refused_pulse;
  bit extra_config_upset;
  bit extra_control_upset;
  bit pending_control_upset;

  int errors = 0;
  int checks = 0;

  task automatic fail(input string what);
    errors++;
    $display("FAIL %0t %s", $time, what);
  endtask

  task automatic check_eq(input string what, input int unsigned got, input int unsigned exp);
    checks++;
    if (got !== exp) fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, exp));
  endtask

  function automatic void model_reset();
    m_run = 0;
    m_ii = 32;
    m_host_bank = 0;
    for (int b = 0; b < BANKS; b++) begin
      m_signed[b] = 0;
      m_periods[b] = 0;
      m_step[b] = 0;
      m_prologue[b] = 0;
      m_kernel[b] = 0;
      m_source[b] = 0;
      m_sig[b] = 0;
      foreach (m_link[b][l]) m_link[b][l] = l % 8;
    end
    m_bank_wr = '0;
    foreach (m_count[k]) m_count[k] = 0;
    foreach (m_frame_count[k]) m_frame_count[k] = 0;
    m_alarm = 0;
    m_refused = 0;
    m_refused_pulse = 0;
    extra_config_upset = 0;
    extra_control_upset = 0;
    pending_control_upset = 0;
  endfunction

  function automatic bit is_link(input int unsigned a);
    return (a >= 'h60) && (a <= 'h6F);
  endfunction

  // Settings of the active copy that are refused outside CONFIG
  function automatic bit is_net(input int unsigned a);
    return (a == 'h09) || (a == 'h0A) || (a == 'h26) || (a == 'h27) || (a == 'h28) || is_link(a);
  endfunction

  function automatic bit in_range(input int unsigned a, input int unsigned d);
    if (is_link(a)) return d < 8;
    case (a)
      'h06: return d < 2;
      'h08: return (d >= 16) && (d <= 64);
      'h09: return d <= 6;
      'h0A: return d + 3 <= m_ii;
      'h26: return d <= 7;
      default: return 1;
    endcase
  endfunction

  // Whether the copy of HOST_BANK takes the network settings, and CTRL bit 1 and SIGNATURE
  function automatic bit open_net(input seq_state_e s);
    if (m_host_bank != active_bank) return !swap_busy;
    return s == SEQ_CONFIG;
  endfunction

  function automatic bit open_any();
    return !((m_host_bank != active_bank) && swap_busy);
  endfunction

  function automatic bit model_refuses(input int unsigned a, input int unsigned d,
                                       input seq_state_e s);
    if (a == 'h02) return !open_any() && (((d >> 1) & 1) != m_signed[m_host_bank]);
    if (a == 'h06) return !in_range(a, d);
    if (a == 'h08) return (s != SEQ_CONFIG) || !in_range(a, d);
    if ((a == 'h0C) || (a == 'h0D)) return !open_any();
    if (is_net(a)) return !open_net(s) || !in_range(a, d);
    return 0;
  endfunction

  // Models the clock edge for the inputs driven now.
  function automatic void model_edge();
    bit refuse;
    bit [COUNTERS-1:0] ev;
    int unsigned hb;
    refuse = 0;
    hb = m_host_bank;
    m_bank_wr = '0;
    if (wr) begin
      refuse = model_refuses(addr, wdata, state);
      if (addr == 'h02) begin
        m_run = wdata & 1;
        if (open_any() && (((wdata >> 1) & 1) != m_signed[hb])) begin
          m_signed[hb] = (wdata >> 1) & 1;
          m_bank_wr[hb] = 1;
        end
      end else if (!refuse) begin
        case (addr)
          'h06: m_host_bank = wdata;
          'h08: m_ii = wdata;
          'h09: m_periods[hb] = wdata;
          'h0A: m_step[hb] = wdata;
          'h0C: m_sig[hb] = (m_sig[hb] & 'hFF00) | wdata;
          'h0D: m_sig[hb] = (m_sig[hb] & 'h00FF) | (wdata << 8);
          'h26: m_prologue[hb] = wdata;
          'h27: m_kernel[hb] = wdata;
          'h28: m_source[hb] = wdata;
          default: if (is_link(addr)) m_link[hb][addr-'h60] = wdata;
        endcase
        if (is_net(addr) || (addr == 'h0C) || (addr == 'h0D)) m_bank_wr[hb] = 1;
      end
    end

    ev = events;
    ev[CNT_CONFIG_UPSETS] |= extra_config_upset;
    ev[CNT_CONTROL_UPSETS] |= pending_control_upset;
    pending_control_upset = extra_control_upset;
    extra_config_upset = 0;
    extra_control_upset = 0;
    for (int k = 0; k < COUNTERS; k++) begin
      if (ev[k] && m_count[k] < 'hFFFF) m_count[k]++;
    end
    for (int k = 0; k < 3; k++) begin
      if (frame_events[k] && m_frame_count[k] < 'hFFFF) m_frame_count[k]++;
    end
    if (soft_reset) begin
      m_count[CNT_MISSING] = 0;
      m_count[CNT_DROPPED] = 0;
      m_count[CNT_TAG_ERRORS] = 0;
      foreach (m_frame_count[k]) m_frame_count[k] = 0;
    end

    if (alarm_set) m_alarm = 1;
    else if (alarm_clr) m_alarm = 0;
    if (refused_set || m_refused_pulse) m_refused = 1;
    else if (refused_clr) m_refused = 0;
    m_refused_pulse = refuse;
  endfunction

  // Inputs change at the falling edge and outputs are checked before the next rising edge.
  task automatic tick();
    model_edge();
    @(posedge clk);
    @(negedge clk);
  endtask

  task automatic idle();
    wr = 1'b0;
    events = '0;
    alarm_set = 1'b0;
    alarm_clr = 1'b0;
    refused_set = 1'b0;
    refused_clr = 1'b0;
    frame_events = '0;
    soft_reset = 1'b0;
  endtask

  // REGISTERED READS
  // The store and the monitor answer for i_addr from a read register in the cycle after it.
  // A check therefore presents one address per clock edge, with every other input idle, and
  // compares the answer after the edge with the model before it. The model steps with each of
  // these edges like with any other, and the stimulus is put back afterwards.
  typedef struct {
    logic wr;
    logic [COUNTERS-1:0] events;
    logic alarm_set;
    logic alarm_clr;
    logic refused_set;
    logic refused_clr;
    logic [2:0] frame_events;
    logic soft_reset;
    reg_addr_t addr;
    reg_data_t wdata;
  } stimulus_t;

  function automatic stimulus_t stimulus_save();
    return '{wr, events, alarm_set, alarm_clr, refused_set, refused_clr, frame_events,
             soft_reset, addr, wdata};
  endfunction

  task automatic stimulus_restore(input stimulus_t v);
    wr           = v.wr;
    events       = v.events;
    alarm_set    = v.alarm_set;
    alarm_clr    = v.alarm_clr;
    refused_set  = v.refused_set;
    refused_clr  = v.refused_clr;
    frame_events = v.frame_events;
    soft_reset   = v.soft_reset;
    addr         = v.addr;
    wdata        = v.wdata;
  endtask

  task automatic read_cfg(input reg_addr_t a, input bit exp_hit, input int unsigned exp,
                          input string what);
    addr = a;
    tick();
    check_eq({what, " hit"}, cfg_rhit, exp_hit);
    if (exp_hit) check_eq({what, " read"}, cfg_rdata, exp);
    check_eq({what, ": no bank write pulse"}, bank_wr, 0);
  endtask

  task automatic read_mon(input reg_addr_t a, input bit exp_hit, input int unsigned exp,
                          input string what);
    addr = a;
    tick();
    check_eq({what, " hit"}, mon_rhit, exp_hit);
    if (exp_hit) check_eq(what, mon_rdata, exp);
  endtask

  // A HOST_BANK write of the checks themselves, taken in every state
  task automatic point_host_bank(input int unsigned b);
    wr = 1'b1;
    addr = ADDR_HOST_BANK;
    wdata = reg_data_t'(b);
    tick();
    wr = 1'b0;
    check_eq("HOST_BANK write of a check: o_refused", cfg_refused, 0);
    check_eq("HOST_BANK write of a check: no bank write pulse", bank_wr, 0);
  endtask

  // CHECKS
  task automatic check_outputs();
    check_eq("o_cfg.ii", cfg.ii, m_ii);
    check_eq("o_cfg.run_req", cfg.run_req, m_run);
    check_eq("o_cfg.host_bank", cfg.host_bank, m_host_bank);
    check_eq("o_refused", cfg_refused, m_refused_pulse);
    check_eq("o_bank_wr", bank_wr, m_bank_wr);
    for (int b = 0; b < BANKS; b++) begin
      check_eq($sformatf("o_bank_cfg[%0d].egress_periods", b), bank_cfg[b].egress_periods,
               m_periods[b]);
      check_eq($sformatf("o_bank_cfg[%0d].egress_step", b), bank_cfg[b].egress_step, m_step[b]);
      check_eq($sformatf("o_bank_cfg[%0d].latent_signed", b), bank_cfg[b].latent_signed,
               m_signed[b]);
      check_eq($sformatf("o_bank_cfg[%0d].prologue", b), bank_cfg[b].prologue, m_prologue[b]);
      check_eq($sformatf("o_bank_cfg[%0d].kernel_id", b), bank_cfg[b].kernel_id, m_kernel[b]);
      check_eq($sformatf("o_bank_cfg[%0d].source_id", b), bank_cfg[b].source_id, m_source[b]);
      check_eq($sformatf("o_signature[%0d]", b), signature[b], m_sig[b]);
      for (int l = 0; l < IN_LINKS; l++) begin
        check_eq($sformatf("o_link_cfg[%0d][%0d]", b, l), link_cfg[b][l].pair, m_link[b][l]);
      end
    end
  endtask

  // Reads of every address of the store, answered from the copy of HOST_BANK
  function automatic int unsigned model_read(input int unsigned a);
    int unsigned hb;
    hb = m_host_bank;
    if (is_link(a)) return m_link[hb][a-'h60];
    case (a)
      'h02: return m_run | (m_signed[hb] << 1);
      'h06: return hb;
      'h08: return m_ii;
      'h09: return m_periods[hb];
      'h0A: return m_step[hb];
      'h0C: return m_sig[hb] & 'hFF;
      'h0D: return m_sig[hb] >> 8;
      'h26: return m_prologue[hb];
      'h27: return m_kernel[hb];
      default: return m_source[hb];
    endcase
  endfunction

  task automatic read_host_copy();
    reg_addr_t a;
    for (int i = 0; i < STORE_ADDRS; i++) begin
      a = (i < $size(STORE_FIRST)) ? STORE_FIRST[i] :
          reg_addr_t'(ADDR_LINK_CFG_FIRST + i - $size(STORE_FIRST));
      read_cfg(a, 1, model_read(a), $sformatf("0x%04h of copy %0d", a, m_host_bank));
    end
  endtask

  task automatic check_cfg_regs();
    stimulus_t saved;
    saved = stimulus_save();
    check_outputs();
    idle();
    for (int pass = 0; pass < BANKS; pass++) begin
      read_host_copy();
      point_host_bank(1 - m_host_bank);
    end
    foreach (NOT_CFG[i]) read_cfg(NOT_CFG[i], 0, 0, $sformatf("no store hit at 0x%04h", NOT_CFG[i]));
    stimulus_restore(saved);
    #1;
  endtask

  task automatic check_mon_outputs();
    check_eq("o_alarm", alarm, m_alarm);
    check_eq("o_refused_sticky", refused_sticky, m_refused);
  endtask

  task automatic check_mon();
    stimulus_t saved;
    saved = stimulus_save();
    check_mon_outputs();
    idle();
    for (int k = 0; k < COUNTERS; k++) begin
      read_mon(reg_addr_t'('h10 + 2 * k), 1, m_count[k] & 'hFF,
               $sformatf("counter %0d low byte", k));
      read_mon(reg_addr_t'('h11 + 2 * k), 1, m_count[k] >> 8,
               $sformatf("counter %0d high byte", k));
    end
    for (int k = 0; k < 3; k++) begin
      read_mon(reg_addr_t'('h50 + 2 * k), 1, m_frame_count[k] & 'hFF,
               $sformatf("frame-path counter %0d low byte", k));
      read_mon(reg_addr_t'('h51 + 2 * k), 1, m_frame_count[k] >> 8,
               $sformatf("frame-path counter %0d high byte", k));
    end
    read_mon('h4F, 0, 0, "no monitor hit at 0x004F");
    read_mon('h56, 0, 0, "no monitor hit at 0x0056");
    read_mon('h0F, 0, 0, "no monitor hit at 0x000F");
    read_mon('h20, 0, 0, "no monitor hit at 0x0020");
    read_mon('h1010, 0, 0, "no monitor hit at 0x1010");
    stimulus_restore(saved);
    #1;
  endtask

  // Writes through the copy of HOST_BANK, with the active bank and swap busy as driven now.
  // The bank write pulse is checked against the model, and against EXPECT_BANK_WR when
  // CHECK_PULSE is set.
  task automatic write_checked(input reg_addr_t a, input int unsigned d, input seq_state_e s,
                               input bit expect_refused, input bit check_pulse,
                               input bit [BANKS-1:0] expect_bank_wr);
    string what;
    what = $sformatf("write 0x%02h to 0x%04h in %s, copy %0d, active %0d, busy %0d", d, a,
                     s.name(), m_host_bank, active_bank, swap_busy);
    check_eq({what, " refusal per table"}, model_refuses(a, d, s), expect_refused);
    wr = 1'b1;
    addr = a;
    wdata = reg_data_t'(d);
    state = s;
    tick();
    wr = 1'b0;
    check_eq({what, ": o_refused"}, cfg_refused, expect_refused);
    if (check_pulse) check_eq({what, ": o_bank_wr"}, bank_wr, expect_bank_wr);
    check_cfg_regs();
  endtask

  task automatic write(input reg_addr_t a, input int unsigned d, input seq_state_e s,
                       input bit expect_refused);
    write_checked(a, d, s, expect_refused, 0, '0);
  endtask

  task automatic write_pulse(input reg_addr_t a, input int unsigned d, input seq_state_e s,
                             input bit expect_refused, input bit [BANKS-1:0] expect_bank_wr);
    write_checked(a, d, s, expect_refused, 1, expect_bank_wr);
  endtask

  // BACKDOOR UPSETS
  // Every triplicated register of the store but the link settings, by index
`define TB_CFG_EACH_REG(reg_idx) \
  case (reg_idx) \
    0: `TB_CFG_REG(u_cfg.u_run) \
    1: `TB_CFG_REG(u_cfg.u_ii) \
    2: `TB_CFG_REG(u_cfg.u_host_bank) \
    3: `TB_CFG_REG(u_cfg.g_bank[0].u_latent_signed) \
    4: `TB_CFG_REG(u_cfg.g_bank[0].u_egress_periods) \
    5: `TB_CFG_REG(u_cfg.g_bank[0].u_egress_step) \
    6: `TB_CFG_REG(u_cfg.g_bank[0].u_prologue) \
    7: `TB_CFG_REG(u_cfg.g_bank[0].u_kernel_id) \
    8: `TB_CFG_REG(u_cfg.g_bank[0].u_source_id) \
    9: `TB_CFG_REG(u_cfg.g_bank[0].u_signature) \
    10: `TB_CFG_REG(u_cfg.g_bank[1].u_latent_signed) \
    11: `TB_CFG_REG(u_cfg.g_bank[1].u_egress_periods) \
    12: `TB_CFG_REG(u_cfg.g_bank[1].u_egress_step) \
    13: `TB_CFG_REG(u_cfg.g_bank[1].u_prologue) \
    14: `TB_CFG_REG(u_cfg.g_bank[1].u_kernel_id) \
    15: `TB_CFG_REG(u_cfg.g_bank[1].u_source_id) \
    default: `TB_CFG_REG(u_cfg.g_bank[1].u_signature) \
  endcase

  // Inverts the bits of MASK in one copy of register REG_IDX
  task automatic upset_cfg_copy(input int reg_idx, input int copy, input logic [15:0] mask);
`define TB_CFG_REG(path) \
    case (copy) \
      0: path.copy0_r ^= mask[$bits(path.copy0_r)-1:0]; \
      1: path.copy1_r ^= mask[$bits(path.copy0_r)-1:0]; \
      default: path.copy2_r ^= mask[$bits(path.copy0_r)-1:0]; \
    endcase
    `TB_CFG_EACH_REG(reg_idx)
`undef TB_CFG_REG
  endtask

  function automatic logic [2:0][15:0] cfg_copies(input int reg_idx);
`define TB_CFG_REG(path) return {16'(path.copy2_r), 16'(path.copy1_r), 16'(path.copy0_r)};
    `TB_CFG_EACH_REG(reg_idx)
`undef TB_CFG_REG
  endfunction

  // Address and expected read of register REG_IDX with HOST_BANK on its bank
  function automatic int unsigned cfg_reg_bank(input int reg_idx);
    return (reg_idx < 3) ? m_host_bank : (reg_idx - 3) / BANK_REGS;
  endfunction

  function automatic reg_addr_t cfg_reg_addr(input int reg_idx);
    case (reg_idx)
      0: return ADDR_CTRL;
      1: return ADDR_II;
      2: return ADDR_HOST_BANK;
      default: return BANK_REG_ADDR[(reg_idx-3)%BANK_REGS];
    endcase
  endfunction

  function automatic int unsigned cfg_reg_read(input int reg_idx);
    int unsigned b;
    b = cfg_reg_bank(reg_idx);
    case (reg_idx)
      0: return m_run | (m_signed[m_host_bank] << 1);
      1: return m_ii;
      2: return m_host_bank;
      default:
      case ((reg_idx - 3) % BANK_REGS)
        0: return m_run | (m_signed[b] << 1);
        1: return m_periods[b];
        2: return m_step[b];
        3: return m_prologue[b];
        4: return m_kernel[b];
        5: return m_source[b];
        default: return m_sig[b] & 'hFF;
      endcase
    endcase
  endfunction

  task automatic flip_link_copy(input int bank, input int copy, input int l);
    case ({bank[0], 2'(copy)})
      3'b000: u_cfg.g_bank[0].u_link_cfg.copy0_r[l*LINK_CFG_W+:LINK_CFG_W] ^= 3'h5;
      3'b001: u_cfg.g_bank[0].u_link_cfg.copy1_r[l*LINK_CFG_W+:LINK_CFG_W] ^= 3'h5;
      3'b010: u_cfg.g_bank[0].u_link_cfg.copy2_r[l*LINK_CFG_W+:LINK_CFG_W] ^= 3'h5;
      3'b100: u_cfg.g_bank[1].u_link_cfg.copy0_r[l*LINK_CFG_W+:LINK_CFG_W] ^= 3'h5;
      3'b101: u_cfg.g_bank[1].u_link_cfg.copy1_r[l*LINK_CFG_W+:LINK_CFG_W] ^= 3'h5;
      default: u_cfg.g_bank[1].u_link_cfg.copy2_r[l*LINK_CFG_W+:LINK_CFG_W] ^= 3'h5;
    endcase
  endtask

  function automatic logic [2:0][IN_LINKS*LINK_CFG_W-1:0] link_copies(input int bank);
    if (bank == 0) return u_cfg.g_bank[0].u_link_cfg.o_copy;
    return u_cfg.g_bank[1].u_link_cfg.o_copy;
  endfunction

  task automatic load_counter(input int k, input logic [COUNTER_W-1:0] value);
    case (k)
      0: begin
        u_mon.g_cnt[0].u_count.copy0_r = value;
        u_mon.g_cnt[0].u_count.copy1_r = value;
        u_mon.g_cnt[0].u_count.copy2_r = value;
      end
      1: begin
        u_mon.g_cnt[1].u_count.copy0_r = value;
        u_mon.g_cnt[1].u_count.copy1_r = value;
        u_mon.g_cnt[1].u_count.copy2_r = value;
      end
      2: begin
        u_mon.g_cnt[2].u_count.copy0_r = value;
        u_mon.g_cnt[2].u_count.copy1_r = value;
        u_mon.g_cnt[2].u_count.copy2_r = value;
      end
      3: begin
        u_mon.g_cnt[3].u_count.copy0_r = value;
        u_mon.g_cnt[3].u_count.copy1_r = value;
        u_mon.g_cnt[3].u_count.copy2_r = value;
      end
      4: begin
        u_mon.g_cnt[4].u_count.copy0_r = value;
        u_mon.g_cnt[4].u_count.copy1_r = value;
        u_mon.g_cnt[4].u_count.copy2_r = value;
      end
      5: begin
        u_mon.g_cnt[5].u_count.copy0_r = value;
        u_mon.g_cnt[5].u_count.copy1_r = value;
        u_mon.g_cnt[5].u_count.copy2_r = value;
      end
      6: begin
        u_mon.g_cnt[6].u_count.copy0_r = value;
        u_mon.g_cnt[6].u_count.copy1_r = value;
        u_mon.g_cnt[6].u_count.copy2_r = value;
      end
      default: begin
        u_mon.g_cnt[7].u_count.copy0_r = value;
        u_mon.g_cnt[7].u_count.copy1_r = value;
        u_mon.g_cnt[7].u_count.copy2_r = value;
      end
    endcase
    m_count[k] = value;
  endtask

  // TESTS
  task automatic test_reset_values();
    check_cfg_regs();
    check_mon();
  endtask

  task automatic test_ranges();
    // II boundaries
    write('h08, 15, SEQ_CONFIG, 1);
    write('h08, 16, SEQ_CONFIG, 0);
    write('h08, 64, SEQ_CONFIG, 0);
    write('h08, 65, SEQ_CONFIG, 1);
    write('h08, 0, SEQ_CONFIG, 1);
    write('h08, 255, SEQ_CONFIG, 1);
    write('h08, 128 + 32, SEQ_CONFIG, 1);

    // HOST_BANK boundaries
    write('h06, 1, SEQ_CONFIG, 0);
    write('h06, 2, SEQ_CONFIG, 1);
    write('h06, 3, SEQ_CONFIG, 1);
    write('h06, 'h81, SEQ_CONFIG, 1);
    write('h06, 255, SEQ_CONFIG, 1);
    write('h06, 0, SEQ_CONFIG, 0);
    write('h06, 2, SEQ_CONFIG, 1);

    // The banked ranges, in the copy of each bank
    for (int b = 0; b < BANKS; b++) begin
      write('h06, b, SEQ_CONFIG, 0);

      // EGRESS_PERIODS boundaries
      write('h09, 6, SEQ_CONFIG, 0);
      write('h09, 7, SEQ_CONFIG, 1);
      write('h09, 0, SEQ_CONFIG, 0);
      write('h09, 8 + 2, SEQ_CONFIG, 1);

      // EGRESS_STEP against the current II
      foreach (II_CASES[i]) begin
        write('h08, II_CASES[i], SEQ_CONFIG, 0);
        write('h0A, II_CASES[i] - 3, SEQ_CONFIG, 0);
        write('h0A, II_CASES[i] - 2, SEQ_CONFIG, 1);
        write('h0A, 0, SEQ_CONFIG, 0);
        write('h0A, 255, SEQ_CONFIG, 1);
      end

      // PROLOGUE boundaries
      write('h26, 7, SEQ_CONFIG, 0);
      write('h26, 8, SEQ_CONFIG, 1);
      write('h26, 'h81, SEQ_CONFIG, 1);
      write('h26, 255, SEQ_CONFIG, 1);
      write('h26, 0, SEQ_CONFIG, 0);
      write('h26, 3 + b, SEQ_CONFIG, 0);

      // KERNEL_ID and SOURCE_ID take every value
      foreach (II_CASES[i]) begin
        write('h27, 255 - II_CASES[i], SEQ_CONFIG, 0);
        write('h28, II_CASES[i] + 128, SEQ_CONFIG, 0);
      end
      write('h27, 0, SEQ_CONFIG, 0);
      write('h28, 255, SEQ_CONFIG, 0);
      write('h27, 'h40 + b, SEQ_CONFIG, 0);
      write('h28, 'h30 + b, SEQ_CONFIG, 0);
    end
    write('h06, 0, SEQ_CONFIG, 0);

    // BANK belongs to the swap control: neither answered, refused nor stored here
    write('h0B, 1, SEQ_CONFIG, 0);
    write('h0B, 2, SEQ_CONFIG, 0);
    write('h0B, 255, SEQ_RUN, 0);
  endtask

  task automatic test_states();
    seq_state_e s;
    write('h08, 40, SEQ_CONFIG, 0);
    write('h09, 3, SEQ_CONFIG, 0);
    write('h0A, 20, SEQ_CONFIG, 0);
    write('h26, 2, SEQ_CONFIG, 0);
    write('h27, 'h11, SEQ_CONFIG, 0);
    write('h28, 'h22, SEQ_CONFIG, 0);
    foreach (OTHER_STATES[i]) begin
      s = OTHER_STATES[i];
      write('h08, 48, s, 1);
      write('h09, 4, s, 1);
      write('h0A, 10, s, 1);
      write('h26, 5, s, 1);
      write('h27, 'h33, s, 1);
      write('h28, 'h44, s, 1);
      write('h0B, 0, s, 0);
      write('h0B, 1, s, 0);
      write('h02, 'hFF, s, 0);
      write('h02, 'h02, s, 0);
      write('h02, 'h01, s, 0);
      write('h02, 'h00, s, 0);
      write('h0C, 'hA0 + i, s, 0);
      write('h0D, 'h50 + i, s, 0);
      write('h06, 1, s, 0);
      write('h06, 0, s, 0);
      write('h06, 4, s, 1);
    end
    write('h02, 'h03, SEQ_CONFIG, 0);
    write('h02, 'hFC, SEQ_CONFIG, 0);
  endtask

  // Every banked setting of the copy of HOST_BANK, taken or refused as one
  task automatic write_bank_settings(input seq_state_e s, input int unsigned seed,
                                     input bit expect_net_refused, input bit expect_any_refused);
    reg_addr_t a[8];
    int unsigned d[8];
    bit refused;
    a = '{16'h0009, 16'h000A, 16'h0026, 16'h0027, 16'h0028, reg_addr_t'('h60 + seed % IN_LINKS),
          16'h000C, 16'h000D};
    d = '{seed % 7, seed % 13, seed % 8, (seed * 7) & 'hFF, (seed * 11) & 'hFF, seed % 8,
          (seed * 3) & 'hFF, (seed * 5) & 'hFF};
    for (int i = 0; i < 8; i++) begin
      refused = (i < 6) ? expect_net_refused : expect_any_refused;
      write_pulse(a[i], d[i], s, refused, refused ? '0 : BANKS'(1) << m_host_bank);
    end
  endtask

  task automatic test_banks();
    seq_state_e s;
    write('h08, 32, SEQ_CONFIG, 0);

    // Both copies written in CONFIG, each pulsing its own bank
    for (int a = 0; a < BANKS; a++) begin
      active_bank = a[0];
      for (int b = 0; b < BANKS; b++) begin
        write('h06, b, SEQ_CONFIG, 0);
        write_bank_settings(SEQ_CONFIG, 20 + 3 * a + b, 0, 0);
      end
    end

    foreach (OTHER_STATES[i]) begin
      s = OTHER_STATES[i];
      for (int a = 0; a < BANKS; a++) begin
        active_bank = a[0];

        // Active copy: network settings refused, CTRL bit 1 and SIGNATURE written
        swap_busy = 1'b0;
        write('h06, a, s, 0);
        write_bank_settings(s, 40 + i, 1, 0);
        swap_busy = 1'b1;
        write_bank_settings(s, 50 + i, 1, 0);
        write_pulse('h02, 'h02, s, 0, BANKS'(1) << a);
        write_pulse('h02, 'h03, s, 0, '0);
        write_pulse('h02, 'h01, s, 0, BANKS'(1) << a);
        write_pulse('h02, 'h00, s, 0, '0);

        // Shadow copy: every setting written unless a swap is busy
        swap_busy = 1'b0;
        write('h06, 1 - a, s, 0);
        write_bank_settings(s, 60 + i + a, 0, 0);
        write_pulse('h02, 'h02, s, 0, BANKS'(1) << (1 - a));
        write_pulse('h02, 'h00, s, 0, BANKS'(1) << (1 - a));
        swap_busy = 1'b1;
        write_bank_settings(s, 70 + i + a, 1, 1);

        // A refused CTRL bit 1 keeps its value and still writes RUN. Only a change of bit 1
        // is a refusal.
        write_pulse('h02, 'h01, s, 0, '0);
        write_pulse('h02, 'h03, s, 1, '0);
        write_pulse('h02, 'h02, s, 1, '0);
        write_pulse('h02, 'h00, s, 0, '0);
        write_pulse('h02, 'hFD, s, 0, '0);
        write_pulse('h02, 'hFE, s, 1, '0);

        // Range checks of the shadow copy when it is open
        swap_busy = 1'b0;
        write_pulse('h09, 7, s, 1, '0);
        write_pulse('h0A, 30, s, 1, '0);
        write_pulse('h26, 8, s, 1, '0);
        write_pulse('h6F, 8, s, 1, '0);
        write_pulse('h06, 2, s, 1, '0);
        write_pulse('h08, 32, s, 1, '0);
        write_pulse('h26, 7, s, 0, BANKS'(1) << (1 - a));
        write_pulse('h0A, 29, s, 0, BANKS'(1) << (1 - a));
        write_pulse('h09, 6, s, 0, BANKS'(1) << (1 - a));
      end
    end

    // Shadow copy closed while busy in CONFIG as well, active copy open
    state = SEQ_CONFIG;
    active_bank = 1'b0;
    swap_busy = 1'b1;
    write('h06, 1, SEQ_CONFIG, 0);
    write_bank_settings(SEQ_CONFIG, 90, 1, 1);
    write('h06, 0, SEQ_CONFIG, 0);
    write_bank_settings(SEQ_CONFIG, 91, 0, 0);

    // A swap turns the old active copy into the shadow, open in RUN
    swap_busy = 1'b0;
    write('h06, 0, SEQ_RUN, 0);
    write_bank_settings(SEQ_RUN, 92, 1, 0);
    active_bank = 1'b1;
    write_bank_settings(SEQ_RUN, 93, 0, 0);
    write('h06, 1, SEQ_RUN, 0);
    write_bank_settings(SEQ_RUN, 94, 1, 0);
    write('h06, 0, SEQ_CONFIG, 0);
    active_bank = 1'b0;
  endtask

  task automatic test_random_writes();
    int unsigned a;
    int unsigned d;
    logic [2:0] s;
    bit exp;
    for (int n = 0; n < RANDOM_WRITES; n++) begin
      case ($urandom_range(
          11
      ))
        0: a = 'h02;
        1: a = 'h08;
        2: a = 'h09;
        3: a = 'h0A;
        4: a = 'h60 + $urandom_range(15);
        5: a = 'h0B;
        6: a = 'h06;
        7: a = 'h26 + $urandom_range(2);
        8: a = 'h0C + $urandom_range(1);
        default: a = $urandom_range(15);
      endcase
      case ($urandom_range(
          3
      ))
        0: d = $urandom_range(255);
        1: d = $urandom_range(70);
        default:
        d = (a == 'h0A) ? m_ii - 4 + $urandom_range(3) : ((a == 'h0B) || (a == 'h06)) ?
            $urandom_range(2) : (a == 'h26) ? $urandom_range(9) : $urandom_range(12, 20);
      endcase
      d &= 'hFF;
      s   = ($urandom_range(3) == 0) ? 3'($urandom_range(5)) : 3'd1;
      if ($urandom_range(15) == 0) active_bank = ~active_bank;
      if ($urandom_range(7) == 0) swap_busy = ($urandom_range(2) == 0);
      exp = model_refuses(a, d, seq_state_e'(s));
      write(reg_addr_t'(a), d, seq_state_e'(s), exp);
    end
    active_bank = 1'b0;
    swap_busy   = 1'b0;
  endtask

  task automatic test_links();
    seq_state_e s;
    for (int b = 0; b < BANKS; b++) begin
      write('h06, b, SEQ_CONFIG, 0);
      for (int l = 0; l < IN_LINKS; l++) begin
        write(reg_addr_t'('h60 + l), 7, SEQ_CONFIG, 0);
        write(reg_addr_t'('h60 + l), 0, SEQ_CONFIG, 0);
        for (int k = 3; k < 8; k++) begin
          write(reg_addr_t'('h60 + l), (1 << k) | $urandom_range(7), SEQ_CONFIG, 1);
        end
        write(reg_addr_t'('h60 + l), 255, SEQ_CONFIG, 1);
        write(reg_addr_t'('h60 + l), $urandom_range(7), SEQ_CONFIG, 0);
      end
    end
    write('h06, 0, SEQ_CONFIG, 0);
    foreach (OTHER_STATES[i]) begin
      s = OTHER_STATES[i];
      write(reg_addr_t'('h60 + i), 'h5A, s, 1);
    end

    // one copy upset in every link field of each bank, repaired and counted once
    for (int b = 0; b < BANKS; b++) begin
      write('h06, b, SEQ_CONFIG, 0);
      for (int l = 0; l < IN_LINKS; l++) begin
        logic [2:0][IN_LINKS*LINK_CFG_W-1:0] good;
        int unsigned config_before;
        int c;
        c = (l + b) % 3;
        good = link_copies(b);
        config_before = m_count[CNT_CONFIG_UPSETS];
        flip_link_copy(b, c, l);
        #1;
        check_eq($sformatf("bank %0d link %0d copy %0d upset: o_tmr_mismatch", b, l, c),
                 cfg_mismatch, 1);
        check_outputs();

        // The first read edge takes the voted value, repairs the copy and counts the upset
        extra_config_upset = 1;
        idle();
        read_cfg(reg_addr_t'('h60 + l), 1, m_link[b][l], $sformatf(
                 "LINK_CFG %0d of bank %0d under an upset", l, b));
        check_eq($sformatf("bank %0d link %0d copy %0d repaired", b, l, c),
                 link_copies(b) == good, 1);
        check_eq($sformatf("bank %0d link %0d: mismatch gone", b, l), cfg_mismatch, 0);
        check_cfg_regs();
        check_eq("CONFIG_UPSETS counts the link upset", m_count[CNT_CONFIG_UPSETS],
                 config_before + 1);
      end
    end
    write('h06, 0, SEQ_CONFIG, 0);
  endtask

  task automatic test_cfg_upsets();
    logic [15:0] good;
    logic [2:0][15:0] copies;
    int unsigned config_before;
    write('h02, 'h01, SEQ_CONFIG, 0);
    write('h08, 48, SEQ_CONFIG, 0);
    for (int b = 0; b < BANKS; b++) begin
      write('h06, b, SEQ_CONFIG, 0);
      write('h02, 'h01 | (b << 1), SEQ_CONFIG, 0);
      write('h09, 5 - b, SEQ_CONFIG, 0);
      write('h0A, 44 - b, SEQ_CONFIG, 0);
      write('h26, 6 - b, SEQ_CONFIG, 0);
      write('h27, 'hC3 + b, SEQ_CONFIG, 0);
      write('h28, 'h3C + b, SEQ_CONFIG, 0);
      write('h0C, 'h96 + b, SEQ_CONFIG, 0);
      write('h0D, 'h69 + b, SEQ_CONFIG, 0);
    end
    for (int r = 0; r < CFG_REGS; r++) begin
      if (r >= 3) write('h06, cfg_reg_bank(r), SEQ_CONFIG, 0);
      for (int c = 0; c < 3; c++) begin
        copies = cfg_copies(r);
        good = copies[0];
        config_before = m_count[CNT_CONFIG_UPSETS];

        upset_cfg_copy(r, c, 16'h5A5B);
        #1;
        check_eq($sformatf("reg %0d copy %0d upset: o_tmr_mismatch", r, c), cfg_mismatch, 1);
        check_outputs();

        // The store's mismatch is wired to CONFIG_UPSETS and lasts one cycle. The first read
        // edge takes the voted value of the upset register and repairs the copy.
        extra_config_upset = 1;
        read_cfg(cfg_reg_addr(r), 1, cfg_reg_read(r), $sformatf(
                 "reg %0d under a copy %0d upset", r, c));
        copies = cfg_copies(r);
        check_eq($sformatf("reg %0d copy %0d repaired", r, c), copies[c], good);
        check_eq($sformatf("reg %0d copy %0d: mismatch gone", r, c), cfg_mismatch, 0);
        check_cfg_regs();
        check_eq("CONFIG_UPSETS counts the upset cycle", m_count[CNT_CONFIG_UPSETS],
                 config_before + 1);
        check_mon();
      end
    end
    write('h06, 0, SEQ_CONFIG, 0);

    // A copy of the bank write pulse is outvoted and reloaded in the next cycle
    for (int c = 0; c < 3; c++) begin
      config_before = m_count[CNT_CONFIG_UPSETS];
      case (c)
        0: u_cfg.u_bank_wr.copy0_r ^= 2'b01;
        1: u_cfg.u_bank_wr.copy1_r ^= 2'b10;
        default: u_cfg.u_bank_wr.copy2_r ^= 2'b11;
      endcase
      #1;
      check_eq($sformatf("bank write copy %0d upset: o_tmr_mismatch", c), cfg_mismatch, 1);
      check_eq($sformatf("bank write copy %0d upset: o_bank_wr voted", c), bank_wr, 0);
      extra_config_upset = 1;
      idle();
      tick();
      check_eq($sformatf("bank write copy %0d: mismatch gone", c), cfg_mismatch, 0);
      check_cfg_regs();
      check_eq("CONFIG_UPSETS counts the bank write upset", m_count[CNT_CONFIG_UPSETS],
               config_before + 1);
    end
  endtask

  task automatic test_count_random();
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      for (int k = 0; k < COUNTERS; k++) events[k] = ($urandom_range(k + 1) == 0);
      for (int k = 0; k < 3; k++) frame_events[k] = ($urandom_range(k + 2) == 0);
      soft_reset = ($urandom_range(499) == 0);
      tick();
      if (n % 97 == 0 || soft_reset) check_mon();
    end
    events = '0;
    frame_events = '0;
    soft_reset = 1'b0;
    tick();
    check_mon();
  endtask

  task automatic do_reset();
    idle();
    rst_n = 1'b0;
    @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    @(negedge clk);
  endtask

  // Loading a saturated counter by backdoor would trip its saturation assertion, so the
  // saturation case runs last and is followed by a reset.
  task automatic test_saturation();
    for (int k = 0; k < COUNTERS; k++) load_counter(k, 16'h00FE);
    #1 check_mon();
    events = '1;
    tick();
    tick();
    events = '0;
    tick();
    for (int k = 0; k < COUNTERS; k++)
      check_eq($sformatf("counter %0d carry", k), m_count[k], 'h0100);
    check_mon();

    for (int k = 0; k < COUNTERS; k++) load_counter(k, 16'hFFFC - 16'(k));
    #1 check_mon();
    events = '1;
    for (int n = 0; n < 12; n++) begin
      tick();
      check_mon();
    end
    events = '0;
    tick();
    for (int k = 0; k < COUNTERS; k++)
      check_eq($sformatf("counter %0d saturated", k), m_count[k], 'hFFFF);
    check_mon();
    do_reset();
    check_cfg_regs();
    check_mon();
  endtask

  task automatic test_mon_upsets();
    int unsigned control_before;

    // A counter copy upset is voted out, repaired and counted once as a control upset
    load_counter(CNT_DROPPED, 16'h1234);
    control_before = m_count[CNT_CONTROL_UPSETS];
    u_mon.g_cnt[CNT_DROPPED].u_count.copy1_r = 16'hBEEF;
    #1 check_eq("counter upset: o_tmr_mismatch", mon_mismatch, 1);
    check_mon_outputs();

    // The first read edge takes the voted count and repairs the copy; the monitor counts its
    // own upset one cycle later
    extra_control_upset = 1;
    read_mon(ADDR_CNT_DROPPED, 1, 'h34, "counter low byte under an upset");
    check_eq("counter copy repaired", u_mon.g_cnt[CNT_DROPPED].u_count.copy1_r, 'h1234);
    check_eq("counter upset: mismatch gone", mon_mismatch, 0);
    check_mon();
    tick();
    check_eq("own upset counted in CONTROL_UPSETS", m_count[CNT_CONTROL_UPSETS],
             control_before + 1);
    check_mon();

    // Own upset meeting an external control upset counts one
    control_before = m_count[CNT_CONTROL_UPSETS];
    u_mon.u_alarm.copy2_r = ~u_mon.u_alarm.copy2_r;
    #1 check_eq("alarm copy upset: o_tmr_mismatch", mon_mismatch, 1);
    check_mon_outputs();
    extra_control_upset = 1;
    tick();
    events[CNT_CONTROL_UPSETS] = 1'b1;
    tick();
    events = '0;
    tick();
    check_eq("own and external upset meeting count one", m_count[CNT_CONTROL_UPSETS],
             control_before + 1);
    check_mon();

    // Upset of the sticky refusal copy
    u_mon.u_refused.copy0_r = ~u_mon.u_refused.copy0_r;
    #1 check_eq("refused copy upset: o_tmr_mismatch", mon_mismatch, 1);
    extra_control_upset = 1;
    tick();
    tick();
    check_mon();
  endtask

  task automatic sticky_step(input bit set_alarm, input bit clr_alarm, input bit set_refused,
                             input bit clr_refused);
    alarm_set   = set_alarm;
    alarm_clr   = clr_alarm;
    refused_set = set_refused;
    refused_clr = clr_refused;
    tick();
    idle();
    check_mon();
  endtask

  task automatic test_sticky();
    sticky_step(1, 0, 1, 0);
    check_eq("alarm set", alarm, 1);
    sticky_step(0, 0, 0, 0);
    check_eq("alarm held", alarm, 1);
    sticky_step(1, 1, 1, 1);
    check_eq("set wins over clear when set", alarm, 1);
    check_eq("refused set wins over clear when set", refused_sticky, 1);
    sticky_step(0, 1, 0, 1);
    check_eq("alarm cleared", alarm, 0);
    check_eq("refused cleared", refused_sticky, 0);
    sticky_step(0, 1, 0, 1);
    check_eq("alarm stays clear", alarm, 0);
    sticky_step(1, 1, 1, 1);
    check_eq("set wins over clear when clear", alarm, 1);
    check_eq("refused set wins over clear when clear", refused_sticky, 1);
    sticky_step(0, 1, 0, 1);

    // A refused write sets the sticky bit through the store's pulse
    write('h08, 99, SEQ_CONFIG, 1);
    tick();
    check_mon();
    check_eq("refused write sets sticky", refused_sticky, 1);
    sticky_step(0, 0, 0, 1);
    check_eq("refused cleared before meeting", refused_sticky, 0);

    // Clear meeting the refusal pulse of a write in the cycle before
    wr = 1'b1;
    addr = 'h09;
    wdata = 8'd9;
    state = SEQ_CONFIG;
    tick();
    wr = 1'b0;
    refused_clr = 1'b1;
    tick();
    idle();
    check_mon();
    check_eq("refusal pulse wins over clear", refused_sticky, 1);
    sticky_step(0, 0, 0, 1);
    check_eq("refused cleared again", refused_sticky, 0);
  endtask

  // SEQUENCE
  initial begin
    void'($urandom(SEED));
    model_reset();
    idle();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_reset_values();
    test_ranges();
    test_states();
    test_banks();
    test_links();
    test_random_writes();
    test_cfg_upsets();
    test_count_random();
    test_mon_upsets();
    test_sticky();
    test_saturation();

    // Reset returns both copies of every register to its table value
    write('h08, 20, SEQ_CONFIG, 0);
    write('h02, 3, SEQ_CONFIG, 0);
    write('h6B, 'h06, SEQ_CONFIG, 0);
    write('h26, 'h05, SEQ_CONFIG, 0);
    write('h06, 1, SEQ_CONFIG, 0);
    write('h02, 3, SEQ_CONFIG, 0);
    write('h09, 4, SEQ_CONFIG, 0);
    write('h0D, 'h77, SEQ_CONFIG, 0);
    write('h27, 'h12, SEQ_CONFIG, 0);
    write('h28, 'h34, SEQ_CONFIG, 0);
    write('h60, 'h07, SEQ_CONFIG, 0);
    events = '1;
    alarm_set = 1'b1;
    tick();
    do_reset();
    check_cfg_regs();
    check_mon();

    if (errors == 0) begin
      $display("PASS tb_cfg (%0d checks)", checks);
      $finish;
    end else begin
      $display("FAIL tb_cfg (%0d of %0d checks failed)", errors, checks);
      $fatal(1, "tb_cfg failed");
    end
  end

  initial begin
    #200ms;
    $display("FAIL tb_cfg time-out");
    $fatal(1, "tb_cfg time-out");
  end

endmodule
