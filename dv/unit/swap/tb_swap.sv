// Testbench of the swap control with the sequencer against a period model of the swap.
module tb_swap;
  import rp_pkg::*;
  import rp_reg_pkg::*;

  // verilator lint_off UNUSEDSIGNAL

  localparam int RESET_CYCLES = 5;
  localparam int TIMEOUT = 400000;
  localparam int CAP_OFFSET = START_LAT - 1;  // phase 0 to the first capture, less the egress time
  localparam int READ_OFFSET = START_LAT + ALARM_LAT;  // phase 0 to the token read, likewise

  typedef struct {
    bit   bank;
    tag_t tag;
  } read_t;

  // CLOCK AND STIMULUS
  logic                       clk;
  logic                       rst_n;
  logic                       soft_reset;
  cfg_t                       cfg;
  bank_cfg_t  [          1:0] bank_cfg;
  logic                       frames_on;
  logic                       offphase;
  logic                       strobe;
  logic                       accept;
  tag_t                       tag;
  tag_t                       next_tag;
  logic                       reg_wr;
  reg_addr_t                  reg_addr;
  reg_data_t                  reg_wdata;
  logic                       swap_req;
  logic                       fault_clr;
  logic       [          1:0] bank_wr;
  logic                       extra_advance;
  logic                       scrub_ue;
  mem_addr_t                  ue_addr;
  logic                       ue_mem;
  logic       [TILE_ID_W-1:0] ue_tile;

  // DUT OUTPUTS
  seq_state_e                 state;
  logic                       expect_frame;
  tmr_bit_t                   sync_start;
  tmr_bit_t                   sync_stop;
  tmr_bit_t                   sync_period;
  maint_t     [          2:0] sync_maint;
  mem_addr_t  [          2:0] sync_base;
  logic       [          1:0] eg_cap;
  logic                       tok_rd;
  token_t                     token;
  logic                       mem_allow;
  logic                       period_start;
  logic                       start;
  logic                       tiles_stop;
  logic                       seq_advance;
  logic                       scrub_advance;
  logic                       seq_mismatch;
  logic                       bank;
  mem_addr_t                  base;
  logic                       bank_fits;
  logic                       busy;
  logic                       bank_refused;
  reg_data_t                  rdata;
  logic                       rhit;
  logic                       swap_mismatch;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // FRONT END
  // Frames come in every expected slot while frames_on is set, and the first one starts the
  // array from ARMED. The classification is registered, as in the front end.
  assign strobe = (frames_on & ((state == SEQ_ARMED) | expect_frame)) | offphase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept   <= 1'b0;
      tag      <= '0;
      next_tag <= '0;
    end else begin
      accept <= strobe & ~soft_reset & ((state == SEQ_ARMED) | expect_frame);
      tag    <= next_tag;
      if (strobe & ~soft_reset & ((state == SEQ_ARMED) | expect_frame)) next_tag <= next_tag + 1'b1;
    end
  end

  assign scrub_advance = seq_advance | extra_advance;

  rp_swap_ctrl u_swap (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_soft_reset   (soft_reset),
      .i_cfg          (cfg),
      .i_bank_cfg     (bank_cfg),
      .i_state        (state),
      .i_period_start (period_start),
      .i_start        (start),
      .i_tiles_stop   (tiles_stop),
      .i_scrub_advance(scrub_advance),
      .i_scrub_ue     (scrub_ue),
      .i_scrub_ue_addr(ue_addr),
      .i_scrub_ue_mem (ue_mem),
      .i_scrub_ue_tile(ue_tile),
      .i_wr           (reg_wr),
      .i_addr         (reg_addr),
      .i_wdata        (reg_wdata),
      .i_swap_req     (swap_req),
      .i_fault_clr    (fault_clr),
      .i_bank_wr      (bank_wr),
      .i_mem_busy     (1'b0),
      .o_bank         (bank),
      .o_base         (base),
      .o_bank_fits    (bank_fits),
      .o_busy         (busy),
      .o_refused      (bank_refused),
      .o_rdata        (rdata),
      .o_rhit         (rhit),
      .o_tmr_mismatch (swap_mismatch)
  );

  rp_sequencer u_seq (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_soft_reset   (soft_reset),
      .i_cfg          (cfg),
      .i_bank_cfg     (bank_cfg),
      .i_bank         (bank),
      .i_base         (base),
      .i_bank_fits    (bank_fits),
      .i_reg_wr       (reg_wr),
      .i_strobe       (strobe),
      .i_accept       (accept),
      .i_tag          (tag),
      .i_tag_gap      (1'b0),
      .i_selftest     (1'b0),
      .i_inframe      (1'b0),
      .i_alarm        (1'b0),
      .i_mem_req      (3'b000),
      .i_maint_armed  (3'b000),
      .o_state        (state),
      .o_expect       (expect_frame),
      .o_sync_start   (sync_start),
      .o_sync_stop    (sync_stop),
      .o_sync_period  (sync_period),
      .o_sync_maint   (sync_maint),
      .o_sync_base    (sync_base),
      .o_eg_cap       (eg_cap),
      .o_tok_rd       (tok_rd),
      .o_token        (token),
      .o_mem_allow    (mem_allow),
      .o_period_start (period_start),
      .o_start        (start),
      .o_tiles_stop   (tiles_stop),
      .o_scrub_advance(seq_advance),
      .o_tmr_mismatch (seq_mismatch)
  );

  // MODEL
  // Periods of a run start at m_t0 + k * II. The model takes the swap at the first period start
  // after the request cycle and plans, for the frame of every period, its token read and its two
  // captures with the egress time of its bank, and the base sent with the period's sync.
  int    cyc = 0;
  int    errors = 0;
  bit    m_running;  // periods counted since the start
  int    m_t0;
  int    m_ii;
  tag_t  m_tag0;  // tag of the first frame of the run
  bit    m_bank;
  int    m_req;  // cycle of a taken request, -1 when none
  int    m_boundary;  // first period start of the new bank
  int    m_check_from;  // captures are checked from this cycle
  int    m_check_to;
  read_t rd_plan                                               [int];
  bit    cap0_plan                                             [int];
  bit    cap1_plan                                             [int];
  int    base_plan                                             [int];
  int    m_clean                                               [2];
  bit    m_no_ue                                               [2];
  int    n_reads = 0;
  int    n_reads_bank                                          [2];
  int    n_caps = 0;
  int    n_bases = 0;
  bit    bank_writing = 0;

  function automatic void fail(input string msg);
    $display("FAIL cycle %0d: %s", cyc, msg);
    errors++;
  endfunction

  function automatic int egress_time(input int b);
    return m_ii * int'(bank_cfg[b].egress_periods) + int'(bank_cfg[b].egress_step);
  endfunction

  function automatic int kernel_base(input int b);
    return BANK_DEPTH * b + int'(bank_cfg[b].prologue) * m_ii;
  endfunction

  function automatic bit clean(input int b);
    return m_no_ue[b] && (m_clean[b] >= CLEAN_PASS);
  endfunction

  // Refusal reasons of a request in the current cycle, from the table of the specification
  function automatic int reasons(input bit pending_or_progress);
    int r;
    int a;
    int s;
    a = int'(m_bank);
    s = 1 - a;
    r = 0;
    if (state != SEQ_RUN) r |= 1 << SWAP_REFUSED_NOT_RUN;
    if (pending_or_progress) r |= 1 << SWAP_REFUSED_BUSY;
    if (bank_cfg[s].source_id != bank_cfg[a].kernel_id) r |= 1 << SWAP_REFUSED_SOURCE;
    if (bank_cfg[s].prologue < bank_cfg[a].egress_periods) r |= 1 << SWAP_REFUSED_SHORT;
    if ((int'(bank_cfg[s].prologue) + 1) * m_ii > BANK_DEPTH ||
        int'(bank_cfg[s].egress_step) > m_ii - 3)
      r |= 1 << SWAP_REFUSED_FIT;
    if (egress_time(a) - egress_time(s) > m_ii - EGRESS_SPACING) r |= 1 << SWAP_REFUSED_EARLY;
    if (!clean(s)) r |= 1 << SWAP_REFUSED_NOT_CLEAN;
    return r;
  endfunction

  // Start check of bank b with the current settings, from the configuration state of the
  // specification
  function automatic bit start_ok(input int b);
    return (int'(cfg.ii) >= II_MIN_DEFAULT) && (int'(cfg.ii) <= II_MAX) &&
        (int'(bank_cfg[b].egress_periods) <= EGRESS_PERIODS_MAX) &&
        (int'(bank_cfg[b].egress_step) <= int'(cfg.ii) - 3) &&
        ((int'(bank_cfg[b].prologue) + 1) * int'(cfg.ii) <= BANK_DEPTH);
  endfunction

  // Plans the outputs of the period starting in cycle p
  function automatic void plan_period(input int p);
    int b;
    int k;
    int t;
    read_t r;
    if (m_req >= 0 && m_boundary < 0 && p > m_req) begin
      m_boundary = p;
      m_bank = !m_bank;
    end
    b = int'(m_bank);
    if (m_boundary >= 0 && p >= m_boundary) begin
      k = (p - m_boundary) / m_ii + 1;
      if (k - 1 < int'(bank_cfg[b].prologue)) base_plan[p+1] = BANK_DEPTH * b + (k - 1) * m_ii;
      else base_plan[p+1] = kernel_base(b);
    end else begin
      base_plan[p+1] = kernel_base(b);
    end
    t = p + egress_time(b);
    r.bank = m_bank;
    r.tag = m_tag0 + tag_t'((p - m_t0) / m_ii);
    rd_plan[t+READ_OFFSET] = r;
    cap0_plan[t+CAP_OFFSET] = 1;
    cap1_plan[t+CAP_OFFSET+1] = 1;
  endfunction

  // CHECKS
  always @(negedge clk) begin
    if (rst_n) begin
      if (seq_mismatch || swap_mismatch) fail("TMR mismatch without an upset");
      for (int k = 1; k < 3; k++) if (sync_base[k] !== sync_base[0]) fail("base copies differ");
      if (sync_period[0]) begin
        if (!base_plan.exists(cyc)) fail("period sync outside the plan");
        else if (int'(sync_base[0]) != base_plan[cyc])
          fail($sformatf("base %0d, model %0d", sync_base[0], base_plan[cyc]));
        n_bases++;
      end
      if (tok_rd && token.valid) begin
        if (!rd_plan.exists(cyc)) fail($sformatf("token %0d read outside the plan", token.tag));
        else if (token.tag !== rd_plan[cyc].tag || token.bank !== rd_plan[cyc].bank)
          fail($sformatf(
               "token tag %0d bank %b, model tag %0d bank %b",
               token.tag,
               token.bank,
               rd_plan[cyc].tag,
               rd_plan[cyc].bank
               ));
        n_reads++;
        n_reads_bank[token.bank]++;
      end else if (rd_plan.exists(cyc) && cyc < m_check_to) begin
        fail($sformatf("token %0d not read", rd_plan[cyc].tag));
      end
      if (cyc >= m_check_from && cyc < m_check_to) begin
        if (eg_cap[0] !== cap0_plan.exists(cyc)) fail($sformatf("first capture %b", eg_cap[0]));
        if (eg_cap[1] !== cap1_plan.exists(cyc)) fail($sformatf("second capture %b", eg_cap[1]));
        n_caps += int'(eg_cap[0]);
      end
      if (!bank_writing && bank !== m_bank) fail($sformatf("bank %b, model %b", bank, m_bank));
    end
  end

  // The model steps at each rising edge, before cyc moves on.
  always @(posedge clk) begin
    if (rst_n) begin
      if (state == SEQ_INIT) begin
        m_clean = '{CLEAN_PASS, CLEAN_PASS};
        m_no_ue = '{1, 1};
      end
      for (int b = 0; b < 2; b++) begin
        if (scrub_advance) m_clean[b]++;
        if (bank_wr[b]) begin
          m_clean[b] = 0;
          m_no_ue[b] = 1;
        end
        if (scrub_ue && int'(ue_addr[MEM_ADDR_W-1]) == b) m_no_ue[b] = 0;
      end
      if (strobe && state == SEQ_ARMED && !soft_reset) begin
        m_running = 1;
        m_t0 = cyc;
        m_tag0 = next_tag;
        m_ii = int'(cfg.ii);
        m_check_from = cyc + 7 * m_ii;
        m_check_to = 1 << 30;
      end
      if (m_running && !soft_reset && cyc >= m_t0 && (cyc - m_t0) % m_ii == 0) plan_period(cyc);
    end
    cyc <= cyc + 1;
  end

  // SCENARIO HELPERS
  task automatic wait_cycle(input int c);
    while (cyc < c) @(negedge clk);
  endtask

  task automatic wait_state(input seq_state_e s, input int limit);
    int t;
    t = cyc + limit;
    while (state != s && cyc < t) @(negedge clk);
    if (state != s) fail($sformatf("state %s not reached", s.name()));
  endtask

  task automatic reg_write(input reg_addr_t addr, input int data);
    reg_wr <= 1'b1;
    reg_addr <= addr;
    reg_wdata <= reg_data_t'(data);
    @(negedge clk);
    reg_wr <= 1'b0;
  endtask

  task automatic reg_read(input reg_addr_t addr, output int data);
    reg_addr <= addr;
    @(negedge clk);
    @(negedge clk);
    if (!rhit) fail($sformatf("no read hit at %h", addr));
    data = int'(rdata);
  endtask

  task automatic expect_reg(input reg_addr_t addr, input int value, input string what);
    int data;
    reg_read(addr, data);
    if (data != value) fail($sformatf("%s reads %h, expected %h", what, data, value));
  endtask

  // A request in the next cycle; returns the cycle and whether the model takes it.
  task automatic request(output int s, output int r);
    r = reasons(busy);
    swap_req <= 1'b1;
    s = cyc;
    @(negedge clk);
    swap_req <= 1'b0;
    if (r == 0) begin
      m_req = s;
      m_boundary = -1;
    end
  endtask

  task automatic start_run(input int ii);
    cfg.ii <= ii_t'(ii);
    cfg.run_req <= 1'b1;
    wait_state(SEQ_ARMED, 10);
    frames_on <= 1'b1;
    wait_state(SEQ_RUN, 10);
  endtask

  task automatic stop_run();
    m_check_to = cyc;
    frames_on   <= 1'b0;
    cfg.run_req <= 1'b0;
    wait_state(SEQ_CONFIG, 1000);
    m_running = 0;
    m_req = -1;
    rd_plan.delete();
    cap0_plan.delete();
    cap1_plan.delete();
    base_plan.delete();
  endtask

  task automatic write_setting(input int b, input bank_cfg_t value);
    bank_cfg[b] <= value;
    bank_wr[b]  <= 1'b1;
    @(negedge clk);
    bank_wr <= '0;
  endtask

  // With the run requested and the model refusing the start, the state stays in CONFIG for
  // 100 cycles.
  task automatic hold_config(input string what);
    if (!cfg.run_req || start_ok(int'(m_bank))) fail($sformatf("scenario: %s would start", what));
    for (int n = 0; n < 100; n++) begin
      if (state != SEQ_CONFIG) begin
        fail($sformatf("%s: state %s, expected CONFIG", what, state.name()));
        break;
      end
      @(negedge clk);
    end
  endtask

  task automatic make_clean();
    extra_advance <= 1'b1;
    repeat (CLEAN_PASS) @(negedge clk);
    extra_advance <= 1'b0;
    @(negedge clk);
  endtask

  // The phase of the current cycle in the model's periods
  function automatic int phase();
    return (cyc - m_t0) % m_ii;
  endfunction

  task automatic wait_phase(input int ph);
    @(negedge clk);
    while (phase() != ph) @(negedge clk);
  endtask

  // SCENARIOS
  initial begin
    int s;
    int r;
    int data;
    int swaps;
    bank_cfg_t b0;
    bank_cfg_t b1;

    rst_n = 1'b0;
    soft_reset = 1'b0;
    cfg = '0;
    cfg.ii = ii_t'(32);
    bank_cfg = '0;
    frames_on = 1'b0;
    offphase = 1'b0;
    reg_wr = 1'b0;
    reg_addr = '0;
    reg_wdata = '0;
    swap_req = 1'b0;
    fault_clr = 1'b0;
    bank_wr = '0;
    extra_advance = 1'b0;
    scrub_ue = 1'b0;
    ue_addr = '0;
    ue_mem = 1'b0;
    ue_tile = '0;
    m_running = 0;
    m_bank = 0;
    m_req = -1;
    m_boundary = -1;
    m_check_from = 1 << 30;
    m_check_to = 1 << 30;
    m_ii = 32;
    n_reads_bank = '{0, 0};
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n <= 1'b1;
    wait_state(SEQ_CONFIG, MEM_DEPTH + 16);
    expect_reg(ADDR_SWAP_STATUS, 1 << SWAP_STATUS_CLEAN, "SWAP_STATUS after INIT");

    // BANK REGISTER
    bank_writing = 1;
    reg_write(ADDR_BANK, 1);
    m_bank = 1;
    if (bank_refused) fail("BANK write of 1 refused");
    @(negedge clk);
    reg_write(ADDR_BANK, 2);
    if (!bank_refused) fail("BANK write of 2 not refused");
    expect_reg(ADDR_BANK, 1, "BANK");
    reg_write(ADDR_BANK, 0);
    m_bank = 0;
    expect_reg(ADDR_BANK, 0, "BANK");
    bank_writing = 0;

    // a request in CONFIG is refused for the state alone
    request(s, r);
    if (r != 1 << SWAP_REFUSED_NOT_RUN) fail("model reasons in CONFIG");
    expect_reg(ADDR_SWAP_REFUSED, r, "SWAP_REFUSED in CONFIG");

    // START CHECKS
    // A new II passes the step check of bank 0 but makes it too long for its bank.
    b0 = '{
        egress_periods: 0,
        egress_step: 20,
        latent_signed: 0,
        prologue: 4,
        kernel_id: 8'h00,
        source_id: 8'h00
    };
    cfg.ii <= ii_t'(32);
    bank_cfg[0] <= b0;
    repeat (100) @(negedge clk);
    cfg.ii <= ii_t'(16);
    repeat (100) @(negedge clk);
    cfg.run_req <= 1'b1;
    @(negedge clk);
    hold_config("step above II - 3");
    cfg.ii <= ii_t'(32);
    @(negedge clk);
    hold_config("II 32 with PROLOGUE 4");
    b0.prologue = 3;
    bank_cfg[0] <= b0;
    @(negedge clk);
    if (!start_ok(0)) fail("scenario: PROLOGUE 3 at II 32 does not start");
    wait_state(SEQ_ARMED, 10);
    cfg.run_req <= 1'b0;
    wait_state(SEQ_CONFIG, 10);

    // A BANK write selects a bank whose step passes but that does not fit.
    b0 = '{
        egress_periods: 0,
        egress_step: 19,
        latent_signed: 0,
        prologue: 0,
        kernel_id: 8'h00,
        source_id: 8'h00
    };
    b1 = '{
        egress_periods: 0,
        egress_step: 2,
        latent_signed: 0,
        prologue: 7,
        kernel_id: 8'h00,
        source_id: 8'h00
    };
    cfg.ii <= ii_t'(22);
    bank_cfg[0] <= b0;
    repeat (100) @(negedge clk);
    bank_cfg[1] <= b1;
    repeat (100) @(negedge clk);
    cfg.ii <= ii_t'(20);
    repeat (100) @(negedge clk);
    cfg.run_req <= 1'b1;
    @(negedge clk);
    hold_config("bank 0 step above II - 3");
    bank_writing = 1;
    reg_write(ADDR_BANK, 1);
    m_bank = 1;
    bank_writing = 0;
    hold_config("bank 1 with PROLOGUE 7 at II 20");
    cfg.run_req <= 1'b0;
    repeat (100) @(negedge clk);
    bank_writing = 1;
    reg_write(ADDR_BANK, 0);
    m_bank = 0;
    bank_writing = 0;
    cfg.ii <= ii_t'(32);
    bank_cfg <= '0;
    repeat (100) @(negedge clk);

    // SWAP WITH A PROLOGUE
    // Old bank: two periods to egress at step 4. New bank: three prologue periods, the most
    // that fits at II 32, and one period at step 25, so in the period after the boundary the
    // last old frame is captured at phase 8 and the first new one at phase 29.
    b0 = '{
        egress_periods: 2,
        egress_step: 4,
        latent_signed: 0,
        prologue: 0,
        kernel_id: 8'h11,
        source_id: 8'h00
    };
    b1 = '{
        egress_periods: 1,
        egress_step: 25,
        latent_signed: 0,
        prologue: 3,
        kernel_id: 8'h22,
        source_id: 8'h11
    };
    write_setting(0, b0);
    write_setting(1, b1);
    make_clean();
    start_run(32);
    wait_cycle(m_t0 + 8 * 32);
    wait_phase(20);
    request(s, r);
    if (r != 0) fail($sformatf("model refuses the first swap: %h", r));
    @(negedge clk);
    if (!busy) fail("no swap pending after the request");
    expect_reg(ADDR_SWAP_STATUS, (1 << SWAP_STATUS_PENDING) | (1 << SWAP_STATUS_CLEAN),
               "SWAP_STATUS pending");
    // second request while pending
    request(s, r);
    if (r != 1 << SWAP_REFUSED_BUSY) fail($sformatf("model reasons while pending %h", r));
    expect_reg(ADDR_SWAP_REFUSED, r, "SWAP_REFUSED while pending");
    while (m_boundary < 0) @(negedge clk);
    // in progress for PROLOGUE + 2 periods from the boundary
    wait_cycle(m_boundary + 5 * 32);
    if (!busy) fail("swap ended before PROLOGUE + 2 periods");
    wait_cycle(m_boundary + 5 * 32 + 2);
    if (busy) fail("swap still in progress after PROLOGUE + 2 periods");
    expect_reg(ADDR_SWAP_STATUS,
               (1 << SWAP_STATUS_BANK) | (1 << SWAP_STATUS_TAKEN) | (1 << SWAP_STATUS_CLEAN),
               "SWAP_STATUS after the swap");
    expect_reg(ADDR_SWAP_COUNT, 1, "SWAP_COUNT");
    expect_reg(ADDR_SWAP_REFUSED, 1 << SWAP_REFUSED_BUSY, "SWAP_REFUSED kept");
    expect_reg(ADDR_BANK, 1, "BANK after the swap");
    wait_cycle(cyc + 4 * 32);
    if (n_reads_bank[0] < 8 || n_reads_bank[1] < 8) fail("frames of both banks not read");

    // REFUSALS
    // Each reason alone, with bank 1 active. Its shadow, bank 0, is made valid first.
    b0 = '{
        egress_periods: 1,
        egress_step: 20,
        latent_signed: 0,
        prologue: 1,
        kernel_id: 8'h33,
        source_id: 8'h22
    };
    write_setting(0, b0);
    request(s, r);
    if (r != 1 << SWAP_REFUSED_NOT_CLEAN) fail($sformatf("model reasons after a write %h", r));
    expect_reg(ADDR_SWAP_REFUSED, r, "SWAP_REFUSED not clean");
    extra_advance <= 1'b1;
    repeat (CLEAN_PASS - 40) @(negedge clk);
    extra_advance <= 1'b0;
    @(negedge clk);
    // less than a full pass from the extra advances, the running slots add a few
    if (m_clean[0] >= CLEAN_PASS) fail("scenario: pass completed too early");
    else begin
      request(s, r);
      if (r != 1 << SWAP_REFUSED_NOT_CLEAN) fail("model reasons before a full pass");
      expect_reg(ADDR_SWAP_REFUSED, r, "SWAP_REFUSED before a full pass");
    end
    make_clean();
    expect_reg(ADDR_SWAP_STATUS,
               (1 << SWAP_STATUS_BANK) | (1 << SWAP_STATUS_TAKEN) | (1 << SWAP_STATUS_CLEAN),
               "SWAP_STATUS shadow clean");

    // source
    b0.source_id = 8'h21;
    bank_cfg[0] <= b0;
    @(negedge clk);
    @(negedge clk);
    request(s, r);
    if (r != 1 << SWAP_REFUSED_SOURCE) fail($sformatf("model source reason %h", r));
    expect_reg(ADDR_SWAP_REFUSED, r, "SWAP_REFUSED source");
    b0.source_id = 8'h22;

    // short: bank 1 frames stay one period, so a prologue of 0 is short only below that
    b0.prologue  = 0;
    bank_cfg[0] <= b0;
    @(negedge clk);
    @(negedge clk);
    request(s, r);
    if (r != 1 << SWAP_REFUSED_SHORT) fail($sformatf("model short reason %h", r));
    expect_reg(ADDR_SWAP_REFUSED, r, "SWAP_REFUSED short");

    // fit, by the prologue and by the step
    b0.prologue = 4;
    bank_cfg[0] <= b0;
    @(negedge clk);
    @(negedge clk);
    request(s, r);
    if (r != 1 << SWAP_REFUSED_FIT) fail($sformatf("model fit reason %h", r));
    expect_reg(ADDR_SWAP_REFUSED, r, "SWAP_REFUSED fit");
    b0.prologue = 1;
    b0.egress_step = 30;
    bank_cfg[0] <= b0;
    @(negedge clk);
    @(negedge clk);
    request(s, r);
    if (r != (1 << SWAP_REFUSED_FIT)) fail($sformatf("model step reason %h", r));
    expect_reg(ADDR_SWAP_REFUSED, r, "SWAP_REFUSED step");

    // early: bank 1 leaves at 57, so 40 is 17 earlier and refused, 41 is 16 and taken later
    b0.egress_periods = 1;
    b0.egress_step = 8;
    bank_cfg[0] <= b0;
    @(negedge clk);
    @(negedge clk);
    request(s, r);
    if (r != 1 << SWAP_REFUSED_EARLY) fail($sformatf("model early reason %h", r));
    expect_reg(ADDR_SWAP_REFUSED, r, "SWAP_REFUSED early");
    b0.egress_step = 9;
    bank_cfg[0] <= b0;
    @(negedge clk);
    @(negedge clk);

    // CANCELS
    // by a double error in the shadow bank while pending, recorded as the fault
    wait_phase(3);
    request(s, r);
    if (r != 0) fail($sformatf("model refuses the swap back: %h", r));
    scrub_ue <= 1'b1;
    ue_addr  <= mem_addr_t'(37);
    ue_mem   <= 1'b1;
    ue_tile  <= 4'd9;
    m_req = -1;
    @(negedge clk);
    scrub_ue <= 1'b0;
    @(negedge clk);
    if (busy) fail("double error did not cancel the swap");
    expect_reg(ADDR_SWAP_STATUS,
               (1 << SWAP_STATUS_BANK) | (1 << SWAP_STATUS_CANCELLED) | (1 << SWAP_STATUS_FAULT),
               "SWAP_STATUS after a fault");
    expect_reg(ADDR_FAULT_ADDR, 37, "FAULT_ADDR");
    expect_reg(ADDR_FAULT_WHERE, 9 | (1 << FAULT_WHERE_MEM), "FAULT_WHERE");
    // a later finding is not recorded, a finding in the active bank never is
    scrub_ue <= 1'b1;
    ue_addr  <= mem_addr_t'(12);
    @(negedge clk);
    ue_addr <= mem_addr_t'(BANK_DEPTH + 5);
    @(negedge clk);
    scrub_ue <= 1'b0;
    expect_reg(ADDR_FAULT_ADDR, 37, "FAULT_ADDR kept");
    fault_clr <= 1'b1;
    @(negedge clk);
    fault_clr <= 1'b0;
    expect_reg(ADDR_SWAP_STATUS, (1 << SWAP_STATUS_BANK) | (1 << SWAP_STATUS_CANCELLED),
               "SWAP_STATUS after the fault clear");
    // the shadow took double errors, so it is not clean until it is written again
    request(s, r);
    if (r != 1 << SWAP_REFUSED_NOT_CLEAN) fail($sformatf("model after the fault %h", r));
    expect_reg(ADDR_SWAP_REFUSED, r, "SWAP_REFUSED after a double error");
    write_setting(0, b0);
    make_clean();

    // by a soft reset
    wait_phase(2);
    request(s, r);
    if (r != 0) fail($sformatf("model refuses before the soft reset: %h", r));
    m_req = -1;
    soft_reset <= 1'b1;
    @(negedge clk);
    soft_reset <= 1'b0;
    m_running = 0;
    frames_on <= 1'b0;
    m_check_to = cyc;
    rd_plan.delete();
    cap0_plan.delete();
    cap1_plan.delete();
    base_plan.delete();
    @(negedge clk);
    if (busy) fail("soft reset did not cancel the swap");
    expect_reg(ADDR_SWAP_STATUS,
               (1 << SWAP_STATUS_BANK) | (1 << SWAP_STATUS_CANCELLED) | (1 << SWAP_STATUS_CLEAN),
               "SWAP_STATUS after a soft reset");
    frames_on <= 1'b1;
    wait_state(SEQ_RUN, 10);

    // by an off-phase strobe, which drains
    wait_cycle(m_t0 + 3 * 32);
    wait_phase(4);
    request(s, r);
    if (r != 0) fail($sformatf("model refuses before the off-phase strobe: %h", r));
    m_req = -1;
    offphase <= 1'b1;
    @(negedge clk);
    offphase <= 1'b0;
    m_check_to = cyc;
    @(negedge clk);
    @(negedge clk);
    if (state != SEQ_DRAIN) fail("off-phase strobe did not drain");
    if (busy) fail("off-phase strobe did not cancel the swap");
    frames_on <= 1'b0;
    wait_state(SEQ_ARMED, 1000);
    m_running = 0;
    rd_plan.delete();
    cap0_plan.delete();
    cap1_plan.delete();
    base_plan.delete();
    expect_reg(ADDR_SWAP_STATUS,
               (1 << SWAP_STATUS_BANK) | (1 << SWAP_STATUS_CANCELLED) | (1 << SWAP_STATUS_CLEAN),
               "SWAP_STATUS after an off-phase strobe");
    frames_on <= 1'b1;
    wait_state(SEQ_RUN, 10);

    // by a configure request
    wait_cycle(m_t0 + 3 * 32);
    wait_phase(1);
    request(s, r);
    if (r != 0) fail($sformatf("model refuses before the configure request: %h", r));
    m_req = -1;
    stop_run();
    if (busy) fail("configure request did not cancel the swap");
    expect_reg(ADDR_SWAP_COUNT, 1, "SWAP_COUNT after cancels");
    expect_reg(ADDR_BANK, 1, "BANK after cancels");

    // SWAP BACK
    // Bank 0 with one prologue period, from a request in the last cycle before a boundary.
    start_run(32);
    wait_cycle(m_t0 + 8 * 32);
    wait_phase(31);
    request(s, r);
    if (r != 0) fail($sformatf("model refuses the swap back: %h", r));
    // A request in the cycle after the take is refused for the new pairing, whose shadow,
    // bank 1, takes a source other than the kernel of bank 0.
    while (bank != 1'b0) @(negedge clk);
    request(s, r);
    if ((r & (1 << SWAP_REFUSED_SOURCE)) == 0)
      fail($sformatf("scenario: no source reason after the take %h", r));
    expect_reg(ADDR_SWAP_REFUSED, r, "SWAP_REFUSED in the cycle after the take");
    wait_cycle(cyc + 8 * 32);
    expect_reg(ADDR_SWAP_COUNT, 2, "SWAP_COUNT after the swap back");
    stop_run();

    // summary
    wait_cycle(cyc + 5);
    $display("tokens read %0d (bank 0 %0d, bank 1 %0d), first captures %0d, bases %0d", n_reads,
             n_reads_bank[0], n_reads_bank[1], n_caps, n_bases);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "tb_swap failed");
    end
  end

  initial begin
    #(TIMEOUT * 10);
    $display("FAIL: time-out");
    $fatal(1, "tb_swap time-out");
  end

endmodule
