// Unit testbench of the configuration store and the upset monitor.
module tb_cfg;

  // verilator lint_off WIDTHEXPAND
  // Every checked field is compared as a 32-bit number.
  import rp_pkg::*;
  import rp_reg_pkg::*;

  localparam int SEED = 32'h5eed_c0f6;
  localparam int RANDOM_WRITES = 3000;
  localparam int RANDOM_CYCLES = 4000;
  localparam reg_addr_t NOT_CFG[6] = '{16'h0000, 16'h0003, 16'h0004, 16'h000E, 16'h0010, 16'h0102};
  localparam int II_CASES[4] = '{16, 32, 33, 64};
  localparam seq_state_e OTHER_STATES[5] = '{SEQ_INIT, SEQ_ARMED, SEQ_RUN, SEQ_DRAIN, SEQ_STOPPING};
  localparam int CFG_REGS = 5;  // CTRL, II, EGRESS_PERIODS, EGRESS_STEP, BANK
  localparam reg_addr_t CFG_UPSET_ADDR[CFG_REGS] = '{16'h0002, 16'h0008, 16'h0009, 16'h000A, 16'h000B};

  logic clk;
  logic rst_n = 1'b0;

  initial clk = 1'b0;

  always #100 clk = ~clk;

  // STIMULUS
  logic wr = 1'b0;
  reg_addr_t addr = '0;
  reg_data_t wdata = '0;
  seq_state_e state = SEQ_INIT;
  logic [COUNTERS-1:0] events = '0;
  logic alarm_set = 1'b0;
  logic alarm_clr = 1'b0;
  logic refused_set = 1'b0;
  logic refused_clr = 1'b0;
  logic [2:0] frame_events = '0;  // self-test pass, self-test fail, displaced
  logic soft_reset = 1'b0;
  logic [15:0] signature;

  // DUT OUTPUTS
  reg_data_t cfg_rdata;
  logic cfg_rhit;
  logic cfg_refused;
  cfg_t cfg;
  link_cfg_t [IN_LINKS-1:0] link_cfg;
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
      .o_rdata       (cfg_rdata),
      .o_rhit        (cfg_rhit),
      .o_refused     (cfg_refused),
      .o_cfg         (cfg),
      .o_link_cfg    (link_cfg),
      .o_signature   (signature),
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
  // Register table values: CTRL 2 bits, II 16 to 64, EGRESS_PERIODS 0 to 6, EGRESS_STEP 0 to II-3,
  // BANK 0 to 1.
  int unsigned m_ctrl;
  int unsigned m_ii;
  int unsigned m_periods;
  int unsigned m_step;
  int unsigned m_bank;
  int unsigned m_link[IN_LINKS];  // pair in bits 2:0
  int unsigned m_count[COUNTERS];
  int unsigned m_frame_count[3];
  int unsigned m_sig;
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
    m_ctrl = 0;
    m_ii = 32;
    m_periods = 0;
    m_step = 0;
    m_bank = 0;
    foreach (m_link[l]) m_link[l] = l % 8;
    foreach (m_count[k]) m_count[k] = 0;
    foreach (m_frame_count[k]) m_frame_count[k] = 0;
    m_sig = 0;
    m_alarm = 0;
    m_refused = 0;
    m_refused_pulse = 0;
    extra_config_upset = 0;
    extra_control_upset = 0;
    pending_control_upset = 0;
  endfunction

  function automatic bit model_refuses(input int unsigned a, input int unsigned d,
                                       input seq_state_e s);
    bit datapath;
    bit in_range;
    datapath = (a == 'h08) || (a == 'h09) || (a == 'h0A) || (a == 'h0B) || ((a >= 'h60) && (a <= 'h6F));
    in_range = 1;
    if ((a >= 'h60) && (a <= 'h6F)) in_range = (d < 8);
    if (a == 'h08) in_range = (d >= 16) && (d <= 64);
    if (a == 'h09) in_range = (d <= 6);
    if (a == 'h0A) in_range = (d + 3 <= m_ii);
    if (a == 'h0B) in_range = (d < 2);
    return datapath && ((s != SEQ_CONFIG) || !in_range);
  endfunction

  // Models the clock edge for the inputs driven now.
  function automatic void model_edge();
    bit refuse;
    bit [COUNTERS-1:0] ev;
    refuse = 0;
    if (wr) begin
      refuse = model_refuses(addr, wdata, state);
      if (!refuse) begin
        case (addr)
          'h02: m_ctrl = wdata & 3;
          'h08: m_ii = wdata;
          'h09: m_periods = wdata;
          'h0A: m_step = wdata;
          'h0B: m_bank = wdata;
          'h0C: m_sig = (m_sig & 'hFF00) | wdata;
          'h0D: m_sig = (m_sig & 'h00FF) | (wdata << 8);
          default: if ((addr >= 'h60) && (addr <= 'h6F)) m_link[addr-'h60] = wdata;
        endcase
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
  } stimulus_t;

  function automatic stimulus_t stimulus_save();
    return '{wr, events, alarm_set, alarm_clr, refused_set, refused_clr, frame_events,
             soft_reset, addr};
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
  endtask

  task automatic read_cfg(input reg_addr_t a, input bit exp_hit, input int unsigned exp,
                          input string what);
    addr = a;
    tick();
    check_eq({what, " hit"}, cfg_rhit, exp_hit);
    if (exp_hit) check_eq({what, " read"}, cfg_rdata, exp);
  endtask

  task automatic read_mon(input reg_addr_t a, input bit exp_hit, input int unsigned exp,
                          input string what);
    addr = a;
    tick();
    check_eq({what, " hit"}, mon_rhit, exp_hit);
    if (exp_hit) check_eq(what, mon_rdata, exp);
  endtask

  // CHECKS
  task automatic check_cfg_regs();
    stimulus_t saved;
    saved = stimulus_save();
    check_eq("o_cfg.ii", cfg.ii, m_ii);
    check_eq("o_cfg.egress_periods", cfg.egress_periods, m_periods);
    check_eq("o_cfg.egress_step", cfg.egress_step, m_step);
    check_eq("o_cfg.run_req", cfg.run_req, m_ctrl & 1);
    check_eq("o_cfg.latent_signed", cfg.latent_signed, m_ctrl >> 1);
    check_eq("o_cfg.bank", cfg.bank, m_bank);
    check_eq("o_refused", cfg_refused, m_refused_pulse);
    check_eq("o_signature", signature, m_sig);
    for (int l = 0; l < IN_LINKS; l++) begin
      check_eq($sformatf("o_link_cfg[%0d]", l), link_cfg[l].pair, m_link[l]);
    end
    idle();
    read_cfg('h02, 1, m_ctrl, "CTRL");
    read_cfg('h08, 1, m_ii, "II");
    read_cfg('h09, 1, m_periods, "EGRESS_PERIODS");
    read_cfg('h0A, 1, m_step, "EGRESS_STEP");
    read_cfg('h0B, 1, m_bank, "BANK");
    read_cfg('h0C, 1, m_sig & 'hFF, "SIGNATURE low");
    read_cfg('h0D, 1, m_sig >> 8, "SIGNATURE high");
    foreach (NOT_CFG[i]) read_cfg(NOT_CFG[i], 0, 0, $sformatf("no store hit at 0x%04h", NOT_CFG[i]));
    for (int l = 0; l < IN_LINKS; l++) begin
      read_cfg(reg_addr_t'('h60 + l), 1, m_link[l], $sformatf("LINK_CFG %0d", l));
    end
    read_cfg('h5F, 0, 0, "no store hit at 0x005F");
    read_cfg('h70, 0, 0, "no store hit at 0x0070");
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

  task automatic write(input reg_addr_t a, input int unsigned d, input seq_state_e s,
                       input bit expect_refused);
    string what;
    what = $sformatf("write 0x%02h to 0x%04h in %s", d, a, s.name());
    check_eq({what, " refusal per table"}, model_refuses(a, d, s), expect_refused);
    wr = 1'b1;
    addr = a;
    wdata = reg_data_t'(d);
    state = s;
    tick();
    wr = 1'b0;
    check_eq({what, ": o_refused"}, cfg_refused, expect_refused);
    check_cfg_regs();
  endtask

  // BACKDOOR UPSETS
  task automatic upset_cfg_copy(input int reg_idx, input int copy, input logic [II_W-1:0] value);
    case (reg_idx)
      0:
      case (copy)
        0: u_cfg.u_ctrl.copy0_r = value[CTRL_W-1:0];
        1: u_cfg.u_ctrl.copy1_r = value[CTRL_W-1:0];
        default: u_cfg.u_ctrl.copy2_r = value[CTRL_W-1:0];
      endcase
      1:
      case (copy)
        0: u_cfg.u_ii.copy0_r = value[II_W-1:0];
        1: u_cfg.u_ii.copy1_r = value[II_W-1:0];
        default: u_cfg.u_ii.copy2_r = value[II_W-1:0];
      endcase
      2:
      case (copy)
        0: u_cfg.u_egress_periods.copy0_r = value[2:0];
        1: u_cfg.u_egress_periods.copy1_r = value[2:0];
        default: u_cfg.u_egress_periods.copy2_r = value[2:0];
      endcase
      3:
      case (copy)
        0: u_cfg.u_egress_step.copy0_r = value[STEP_W-1:0];
        1: u_cfg.u_egress_step.copy1_r = value[STEP_W-1:0];
        default: u_cfg.u_egress_step.copy2_r = value[STEP_W-1:0];
      endcase
      default:
      case (copy)
        0: u_cfg.u_bank.copy0_r = value[0];
        1: u_cfg.u_bank.copy1_r = value[0];
        default: u_cfg.u_bank.copy2_r = value[0];
      endcase
    endcase
  endtask

  function automatic logic [2:0][7:0] cfg_copies(input int reg_idx);
    case (reg_idx)
      0: return {8'(u_cfg.u_ctrl.copy2_r), 8'(u_cfg.u_ctrl.copy1_r), 8'(u_cfg.u_ctrl.copy0_r)};
      1: return {8'(u_cfg.u_ii.copy2_r), 8'(u_cfg.u_ii.copy1_r), 8'(u_cfg.u_ii.copy0_r)};
      2:
      return {
        8'(u_cfg.u_egress_periods.copy2_r),
        8'(u_cfg.u_egress_periods.copy1_r),
        8'(u_cfg.u_egress_periods.copy0_r)
      };
      3:
      return {
        8'(u_cfg.u_egress_step.copy2_r),
        8'(u_cfg.u_egress_step.copy1_r),
        8'(u_cfg.u_egress_step.copy0_r)
      };
      default:
      return {8'(u_cfg.u_bank.copy2_r), 8'(u_cfg.u_bank.copy1_r), 8'(u_cfg.u_bank.copy0_r)};
    endcase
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

    // BANK boundaries
    write('h0B, 1, SEQ_CONFIG, 0);
    write('h0B, 2, SEQ_CONFIG, 1);
    write('h0B, 3, SEQ_CONFIG, 1);
    write('h0B, 'h81, SEQ_CONFIG, 1);
    write('h0B, 255, SEQ_CONFIG, 1);
    write('h0B, 0, SEQ_CONFIG, 0);
    write('h0B, 2, SEQ_CONFIG, 1);
    write('h0B, 1, SEQ_CONFIG, 0);
  endtask

  task automatic test_states();
    seq_state_e s;
    write('h08, 40, SEQ_CONFIG, 0);
    write('h09, 3, SEQ_CONFIG, 0);
    write('h0A, 20, SEQ_CONFIG, 0);
    write('h0B, 1, SEQ_CONFIG, 0);
    foreach (OTHER_STATES[i]) begin
      s = OTHER_STATES[i];
      write('h08, 48, s, 1);
      write('h09, 4, s, 1);
      write('h0A, 10, s, 1);
      write('h0B, 0, s, 1);
      write('h0B, 1, s, 1);
      write('h02, 'hFF, s, 0);
      write('h02, 'h02, s, 0);
      write('h02, 'h01, s, 0);
      write('h02, 'h00, s, 0);
    end
    write('h02, 'h03, SEQ_CONFIG, 0);
    write('h02, 'hFC, SEQ_CONFIG, 0);
  endtask

  task automatic test_random_writes();
    int unsigned a;
    int unsigned d;
    logic [2:0] s;
    bit exp;
    for (int n = 0; n < RANDOM_WRITES; n++) begin
      case ($urandom_range(
          6
      ))
        0: a = 'h02;
        1: a = 'h08;
        2: a = 'h09;
        3: a = 'h0A;
        4: a = 'h60 + $urandom_range(15);
        5: a = 'h0B;
        default: a = $urandom_range(15);
      endcase
      case ($urandom_range(
          3
      ))
        0: d = $urandom_range(255);
        1: d = $urandom_range(70);
        default:
        d = (a == 'h0A) ? m_ii - 4 + $urandom_range(3) : (a == 'h0B) ? $urandom_range(2) :
            $urandom_range(12, 20);
      endcase
      d &= 'hFF;
      s   = ($urandom_range(3) == 0) ? 3'($urandom_range(5)) : 3'd1;
      exp = model_refuses(a, d, seq_state_e'(s));
      write(reg_addr_t'(a), d, seq_state_e'(s), exp);
    end
  endtask

  task automatic test_links();
    seq_state_e s;
    for (int l = 0; l < IN_LINKS; l++) begin
      write(reg_addr_t'('h60 + l), 7, SEQ_CONFIG, 0);
      write(reg_addr_t'('h60 + l), 0, SEQ_CONFIG, 0);
      for (int b = 3; b < 8; b++) begin
        write(reg_addr_t'('h60 + l), (1 << b) | $urandom_range(7), SEQ_CONFIG, 1);
      end
      write(reg_addr_t'('h60 + l), 255, SEQ_CONFIG, 1);
      write(reg_addr_t'('h60 + l), $urandom_range(7), SEQ_CONFIG, 0);
    end
    foreach (OTHER_STATES[i]) begin
      s = OTHER_STATES[i];
      write(reg_addr_t'('h60 + i), 'h5A, s, 1);
    end

    // one copy upset in every link field, repaired and counted once
    for (int l = 0; l < IN_LINKS; l++) begin
      logic [$bits(link_cfg)-1:0] good;
      int unsigned config_before;
      int c;
      c = l % 3;
      good = u_cfg.u_link_cfg.copy0_r;
      config_before = m_count[CNT_CONFIG_UPSETS];
      case (c)
        0: u_cfg.u_link_cfg.copy0_r[l*LINK_CFG_W+:LINK_CFG_W] ^= 3'h5;
        1: u_cfg.u_link_cfg.copy1_r[l*LINK_CFG_W+:LINK_CFG_W] ^= 3'h5;
        default: u_cfg.u_link_cfg.copy2_r[l*LINK_CFG_W+:LINK_CFG_W] ^= 3'h5;
      endcase
      #1;
      check_eq($sformatf("link %0d copy %0d upset: o_tmr_mismatch", l, c), cfg_mismatch, 1);
      check_eq($sformatf("o_link_cfg[%0d] voted", l), link_cfg[l].pair, m_link[l]);

      // The first read edge takes the voted value, repairs the copy and counts the upset
      extra_config_upset = 1;
      idle();
      read_cfg(reg_addr_t'('h60 + l), 1, m_link[l], $sformatf("LINK_CFG %0d under an upset", l));
      check_eq($sformatf("link %0d copy %0d repaired", l, c), u_cfg.u_link_cfg.o_copy[c] == good,
               1);
      check_eq($sformatf("link %0d: mismatch gone", l), cfg_mismatch, 0);
      check_cfg_regs();
      check_eq("CONFIG_UPSETS counts the link upset", m_count[CNT_CONFIG_UPSETS],
               config_before + 1);
    end
  endtask

  task automatic test_cfg_upsets();
    logic [7:0] good;
    logic [II_W-1:0] bad;
    logic [2:0][7:0] copies;
    int unsigned config_before;
    write('h02, 'h01, SEQ_CONFIG, 0);
    write('h08, 48, SEQ_CONFIG, 0);
    write('h09, 5, SEQ_CONFIG, 0);
    write('h0A, 44, SEQ_CONFIG, 0);
    write('h0B, 1, SEQ_CONFIG, 0);
    for (int r = 0; r < CFG_REGS; r++) begin
      for (int c = 0; c < 3; c++) begin
        copies = cfg_copies(r);
        good = copies[0];
        bad = good[II_W-1:0] ^ ((r == 0) ? 7'h03 : (r == 2) ? 7'h05 : (r == 4) ? 7'h01 : 7'h15);
        config_before = m_count[CNT_CONFIG_UPSETS];

        upset_cfg_copy(r, c, bad);
        #1;
        check_eq($sformatf("reg %0d copy %0d upset: o_tmr_mismatch", r, c), cfg_mismatch, 1);
        check_eq("o_cfg.ii voted", cfg.ii, m_ii);
        check_eq("o_cfg.egress_periods voted", cfg.egress_periods, m_periods);
        check_eq("o_cfg.egress_step voted", cfg.egress_step, m_step);
        check_eq("o_cfg.run_req voted", cfg.run_req, m_ctrl & 1);
        check_eq("o_cfg.bank voted", cfg.bank, m_bank);

        // The store's mismatch is wired to CONFIG_UPSETS and lasts one cycle. The first read
        // edge takes the voted value of the upset register and repairs the copy.
        extra_config_upset = 1;
        read_cfg(CFG_UPSET_ADDR[r], 1, (r == 0) ? m_ctrl : (r == 1) ? m_ii : (r == 2) ? m_periods :
                 (r == 3) ? m_step : m_bank, $sformatf("reg %0d under a copy %0d upset", r, c));
        copies = cfg_copies(r);
        check_eq($sformatf("reg %0d copy %0d repaired", r, c), copies[c], good);
        check_eq($sformatf("reg %0d copy %0d: mismatch gone", r, c), cfg_mismatch, 0);
        check_cfg_regs();
        check_eq("CONFIG_UPSETS counts the upset cycle", m_count[CNT_CONFIG_UPSETS],
                 config_before + 1);
        check_mon();
      end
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
    test_links();
    test_random_writes();
    test_cfg_upsets();
    test_count_random();
    test_mon_upsets();
    test_sticky();
    test_saturation();

    // Reset returns every register to its table value
    write('h08, 20, SEQ_CONFIG, 0);
    write('h02, 3, SEQ_CONFIG, 0);
    write('h0B, 1, SEQ_CONFIG, 0);
    write('h6B, 'h06, SEQ_CONFIG, 0);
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
