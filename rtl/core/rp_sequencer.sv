// Array sequencer with the frame token table.
module rp_sequencer
  import rp_pkg::*;
#(
    parameter int II_MIN = II_MIN_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_reset,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,  // ii, run_req
    input bank_cfg_t [1:0] i_bank_cfg,  // egress timing of each bank
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_bank,  // active bank, from the swap control
    input mem_addr_t i_base,  // base of the period starting this cycle
    input logic i_bank_fits,  // active bank program fits its bank
    input logic i_reg_wr,  // register write, settings change in the next cycle
    input logic i_strobe,  // front-end input register, cycle 1
    input logic i_accept,  // registered classification, cycle 2
    input tag_t i_tag,
    input logic i_tag_gap,
    input logic i_selftest,
    input logic i_inframe,
    input logic i_alarm,
    input tmr_bit_t i_mem_req,  // a memory command takes the slot in the sync output register
    input tmr_bit_t i_maint_armed,
    output seq_state_e o_state,
    output logic o_expect,
    output tmr_bit_t o_sync_start,
    output tmr_bit_t o_sync_stop,
    output tmr_bit_t o_sync_period,
    output maint_t [2:0] o_sync_maint,
    output mem_addr_t [2:0] o_sync_base,  // base of the next period's bank
    output logic [1:0] o_eg_cap,
    output logic o_tok_rd,
    output token_t o_token,
    output logic o_mem_allow,
    output logic o_period_start,  // a running period sync is formed this cycle
    output logic o_start,  // that period start is a start from ARMED
    output logic o_tiles_stop,  // a stop sync is formed this cycle
    output logic o_scrub_advance,  // the scrub pointer moves on this cycle
    output logic o_tmr_mismatch
);

  localparam int STATE_W = $bits(seq_state_e);
  localparam int TOKEN_W = $bits(token_t);
  localparam int PHASE_W = II_W + 1;  // holds step + offset sums up to II_MAX + 7
  localparam int STEP0_PHASE = START_LAT - 1;
  localparam int READ_OFFSET = STEP0_PHASE + 1 + ALARM_LAT;
  localparam int SLOT_W = 5;  // stopped maintenance slot every 32 cycles

  typedef logic [TOKEN_IDX_W-1:0] token_idx_t;
  typedef logic [PHASE_W-1:0] phase_sum_t;
  typedef token_t [TOKENS-1:0] token_table_t;
  typedef logic [MAINT_ADDR_W-1:0] scrub_addr_t;

  typedef struct packed {
    logic       rd;
    token_idx_t idx;
    token_t     token;
  } token_read_t;

  // VOTED STATE
  // verilator lint_off PINCONNECTEMPTY
  // Only the voted value of the triplicated registers is used.
  seq_state_e                 state;
  seq_state_e                 state_nxt;
  logic         [STATE_W-1:0] state_bits;
  logic                       state_mismatch;
  ii_t                        phase;
  ii_t                        phase_nxt;
  logic                       phase_mismatch;
  token_idx_t                 period;
  token_idx_t                 period_nxt;
  logic                       period_mismatch;
  token_idx_t                 elapsed;
  token_idx_t                 elapsed_nxt;
  logic                       elapsed_mismatch;
  logic         [        2:0] run_flags;  // late capture, previous period, current period
  logic         [        2:0] run_flags_nxt;
  logic                       run_mismatch;
  token_table_t               tokens;
  token_table_t               tokens_nxt;
  logic                       tokens_mismatch;
  scrub_addr_t                scrub_ptr;
  scrub_addr_t                scrub_ptr_nxt;
  logic                       scrub_mismatch;
  logic         [ SLOT_W-1:0] slot_count;
  logic         [ SLOT_W-1:0] slot_count_nxt;
  logic                       slot_mismatch;
  token_read_t                read_r;
  token_read_t                read_nxt;
  logic                       read_mismatch;
  logic         [        1:0] eg_cap;
  logic         [        1:0] eg_cap_nxt;
  logic                       eg_cap_mismatch;
  logic                       expect_frame;
  logic                       expect_nxt;
  logic                       expect_mismatch;
  logic                       alarm_prev;
  logic                       alarm_mismatch;
  logic                       timing_mismatch;
  logic                       start_mismatch;

  rp_tmr_reg #(
      .WIDTH      (STATE_W),
      .RESET_VALUE(STATE_W'(SEQ_INIT))
  ) u_state (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (state_nxt),
      .o_q       (state_bits),
      .o_copy    (),
      .o_mismatch(state_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH(II_W)
  ) u_phase (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (phase_nxt),
      .o_q       (phase),
      .o_copy    (),
      .o_mismatch(phase_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH(TOKEN_IDX_W)
  ) u_period (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (period_nxt),
      .o_q       (period),
      .o_copy    (),
      .o_mismatch(period_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH(TOKEN_IDX_W)
  ) u_elapsed (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (elapsed_nxt),
      .o_q       (elapsed),
      .o_copy    (),
      .o_mismatch(elapsed_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH(3)
  ) u_run (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (run_flags_nxt),
      .o_q       (run_flags),
      .o_copy    (),
      .o_mismatch(run_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH(TOKENS * TOKEN_W)
  ) u_tokens (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (tokens_nxt),
      .o_q       (tokens),
      .o_copy    (),
      .o_mismatch(tokens_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH(MAINT_ADDR_W)
  ) u_scrub (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (scrub_ptr_nxt),
      .o_q       (scrub_ptr),
      .o_copy    (),
      .o_mismatch(scrub_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH(SLOT_W)
  ) u_slot (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (slot_count_nxt),
      .o_q       (slot_count),
      .o_copy    (),
      .o_mismatch(slot_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH($bits(token_read_t))
  ) u_read (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (read_nxt),
      .o_q       (read_r),
      .o_copy    (),
      .o_mismatch(read_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH(2)
  ) u_eg_cap (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (eg_cap_nxt),
      .o_q       (eg_cap),
      .o_copy    (),
      .o_mismatch(eg_cap_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH(1)
  ) u_expect (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (expect_nxt),
      .o_q       (expect_frame),
      .o_copy    (),
      .o_mismatch(expect_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH(1)
  ) u_alarm (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (i_alarm),
      .o_q       (alarm_prev),
      .o_copy    (),
      .o_mismatch(alarm_mismatch)
  );

  // verilator lint_on PINCONNECTEMPTY

  assign state = seq_state_e'(state_bits);

  assign o_tmr_mismatch = state_mismatch | phase_mismatch | period_mismatch |
                          elapsed_mismatch | run_mismatch | tokens_mismatch |
                          scrub_mismatch | slot_mismatch | read_mismatch | eg_cap_mismatch |
                          expect_mismatch | alarm_mismatch | timing_mismatch |
                          start_mismatch;

  // CONFIGURATION CHECKS
  // Registered with the fit check of the swap control, from the same settings in the same
  // cycle, and kept for both banks so that a BANK write selects its own. Settings change in
  // the cycle after a register write, so the move to ARMED waits for a cycle with no write in
  // it or in the one before.
  typedef struct packed {
    logic       no_write;
    logic       ii_ok;
    logic [1:0] bank_ok;  // egress periods and step of each bank
  } start_checks_t;

  start_checks_t start_checks_nxt;
  start_checks_t start_checks;
  logic          cfg_ok;

  /* verilator lint_off UNUSEDSIGNAL */
  bank_cfg_t     active_cfg;  // egress timing only
  /* verilator lint_on UNUSEDSIGNAL */

  assign active_cfg = i_bank_cfg[i_bank];
  assign start_checks_nxt.no_write = ~i_reg_wr;
  assign start_checks_nxt.ii_ok = (i_cfg.ii >= ii_t'(II_MIN)) && (i_cfg.ii <= ii_t'(II_MAX));

  for (genvar b = 0; b < 2; b++) begin : g_start_checks
    assign start_checks_nxt.bank_ok[b] =
        (i_bank_cfg[b].egress_periods <= EGRESS_PERIODS_W'(EGRESS_PERIODS_MAX)) &&
        (phase_sum_t'(i_bank_cfg[b].egress_step) + phase_sum_t'(3) <= phase_sum_t'(i_cfg.ii));
  end

  // verilator lint_off PINCONNECTEMPTY
  rp_tmr_reg #(
      .WIDTH($bits(start_checks_t))
  ) u_start_checks (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (start_checks_nxt),
      .o_q       (start_checks),
      .o_copy    (),
      .o_mismatch(start_mismatch)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign cfg_ok = start_checks.no_write & ~i_reg_wr & start_checks.ii_ok &
      start_checks.bank_ok[i_bank] & i_bank_fits;

  // EGRESS AND READ PHASES
  // One set per bank, because each frame leaves with the timing of its own bank. Offsets are
  // reduced by one compare and subtract because a sum never reaches 2 * II. The set is
  // registered, which keeps the sums off the paths from the settings inputs to the capture and
  // read registers. The settings of the active bank change only in CONFIG and those of the
  // shadow bank are used only after a swap, so the cycle of delay is never seen.
  typedef struct packed {
    logic       cap0_wrap;
    logic       cap1_wrap;
    ii_t        cap0_phase;
    ii_t        cap1_phase;
    ii_t        read_phase;
    token_idx_t cap0_back;
    token_idx_t cap1_back;
    token_idx_t read_back;
  } egress_timing_t;

  phase_sum_t ii_wide;
  phase_sum_t [1:0] cap0_sum;
  phase_sum_t [1:0] cap1_sum;
  phase_sum_t [1:0] read_sum;
  egress_timing_t [1:0] timing_nxt;
  egress_timing_t [1:0] timing;
  logic [1:0] read_wrap_nxt;
  logic [1:0] cap0_wrap;
  logic [1:0] cap1_wrap;
  ii_t [1:0] cap0_phase;
  ii_t [1:0] cap1_phase;
  ii_t [1:0] read_phase;
  token_idx_t [1:0] cap0_back;
  token_idx_t [1:0] cap1_back;
  token_idx_t [1:0] read_back;

  assign ii_wide = phase_sum_t'(i_cfg.ii);

  for (genvar b = 0; b < 2; b++) begin : g_timing
    assign cap0_sum[b] = phase_sum_t'(i_bank_cfg[b].egress_step) + phase_sum_t'(STEP0_PHASE);
    assign cap1_sum[b] = cap0_sum[b] + 1'b1;
    assign read_sum[b] = phase_sum_t'(i_bank_cfg[b].egress_step) + phase_sum_t'(READ_OFFSET);

    assign timing_nxt[b].cap0_wrap = (cap0_sum[b] >= ii_wide);
    assign timing_nxt[b].cap1_wrap = (cap1_sum[b] >= ii_wide);
    assign read_wrap_nxt[b] = (read_sum[b] >= ii_wide);
    assign timing_nxt[b].cap0_phase =
        ii_t'(timing_nxt[b].cap0_wrap ? cap0_sum[b] - ii_wide : cap0_sum[b]);
    assign timing_nxt[b].cap1_phase =
        ii_t'(timing_nxt[b].cap1_wrap ? cap1_sum[b] - ii_wide : cap1_sum[b]);
    assign timing_nxt[b].read_phase =
        ii_t'(read_wrap_nxt[b] ? read_sum[b] - ii_wide : read_sum[b]);
    assign timing_nxt[b].cap0_back = token_idx_t'(i_bank_cfg[b].egress_periods) +
        token_idx_t'(timing_nxt[b].cap0_wrap);
    assign timing_nxt[b].cap1_back = token_idx_t'(i_bank_cfg[b].egress_periods) +
        token_idx_t'(timing_nxt[b].cap1_wrap);
    assign timing_nxt[b].read_back = token_idx_t'(i_bank_cfg[b].egress_periods) +
        token_idx_t'(read_wrap_nxt[b]);

    assign cap0_wrap[b]  = timing[b].cap0_wrap;
    assign cap1_wrap[b]  = timing[b].cap1_wrap;
    assign cap0_phase[b] = timing[b].cap0_phase;
    assign cap1_phase[b] = timing[b].cap1_phase;
    assign read_phase[b] = timing[b].read_phase;
    assign cap0_back[b]  = timing[b].cap0_back;
    assign cap1_back[b]  = timing[b].cap1_back;
    assign read_back[b]  = timing[b].read_back;
  end

  // verilator lint_off PINCONNECTEMPTY
  rp_tmr_reg #(
      .WIDTH(2 * $bits(egress_timing_t))
  ) u_timing (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (timing_nxt),
      .o_q       (timing),
      .o_copy    (),
      .o_mismatch(timing_mismatch)
  );
  // verilator lint_on PINCONNECTEMPTY

  // PERIOD TIMING
  logic counting;
  logic start;
  logic boundary;
  logic token_write;
  logic period_end;
  logic run_cur;
  logic run_prev;
  logic prev_ran;
  logic any_valid;
  logic stop_now;

  assign counting   = (state == SEQ_RUN) || (state == SEQ_DRAIN) || (state == SEQ_STOPPING);
  assign start      = (state == SEQ_ARMED) & i_strobe & ~i_soft_reset;
  assign boundary   = counting & (phase == '0);
  assign period_end = (phase == i_cfg.ii - 1'b1);
  assign run_cur    = run_flags[0];
  assign run_prev   = run_flags[1];

  // The run flags move at the end of phase 0, so in that cycle run_cur still describes
  // the period before.
  assign prev_ran   = (phase == '0) ? run_cur : run_prev;

  always_comb begin
    any_valid = 1'b0;
    for (int i = 0; i < TOKENS; i++) begin
      any_valid = any_valid | tokens[i].valid;
    end
  end

  assign stop_now = boundary & run_cur &
                    ((state == SEQ_STOPPING) | ((state == SEQ_DRAIN) & ~any_valid));

  always_comb begin
    if ((state == SEQ_INIT) || (state == SEQ_CONFIG) || i_soft_reset) begin
      phase_nxt = '0;
    end else if (start) begin
      phase_nxt = ii_t'(1);
    end else if (period_end) begin
      phase_nxt = '0;
    end else begin
      phase_nxt = phase + 1'b1;
    end
  end

  always_comb begin
    period_nxt  = period;
    elapsed_nxt = elapsed;
    if (start || i_soft_reset) begin
      period_nxt  = '0;
      elapsed_nxt = '0;
    end else if (period_end) begin
      period_nxt = period + 1'b1;
      if (elapsed != '1) begin
        elapsed_nxt = elapsed + 1'b1;
      end
    end
  end

  // A wrapped capture falls at phase 2 at the latest, and CONFIG clears the flags only at the
  // end of its first cycle, so the wrapped captures of the last period still leave. A start
  // in old phase 1 moves the phase, so a capture due in old phase 2 is carried by the late
  // capture flag.
  always_comb begin
    run_flags_nxt = {1'b0, run_flags[1:0]};
    if ((state == SEQ_INIT) || (state == SEQ_CONFIG) || i_soft_reset) begin
      run_flags_nxt = '0;
    end else if (start) begin
      run_flags_nxt = {cap1_wrap[i_bank] & (cap1_phase[i_bank] == phase + 1'b1) & prev_ran, 2'b01};
    end else if (phase == '0) begin
      run_flags_nxt = {1'b0, run_cur, run_cur & ~stop_now};
    end
  end

  // MAINTENANCE
  // Zeroing after reset takes one slot per cycle and walks the word address of the scrub
  // pointer, which it leaves at word 0 of the schedule memory. A running period gives the
  // slot of its reserved step, and a stopped array one slot every 32 cycles.
  logic     zeroing;
  logic     zero_last;
  logic     armed;
  logic     mem_req;
  logic     run_slot;
  logic     stop_slot;
  maint_t   maint_nxt;
  tmr_bit_t sent_copy;
  logic     scrub_sent;

  // verilator lint_off PINCONNECTEMPTY
  // Mismatches of these copies are reported where the copies are held.
  rp_vote3 #(
      .WIDTH(1)
  ) u_armed_vote (
      .i_copy    (i_maint_armed),
      .o_q       (armed),
      .o_mismatch()
  );

  rp_vote3 #(
      .WIDTH(1)
  ) u_req_vote (
      .i_copy    (i_mem_req),
      .o_q       (mem_req),
      .o_mismatch()
  );

  rp_vote3 #(
      .WIDTH(1)
  ) u_sent_vote (
      .i_copy    (sent_copy),
      .o_q       (scrub_sent),
      .o_mismatch()
  );
  // verilator lint_on PINCONNECTEMPTY

  for (genvar k = 0; k < 3; k++) begin : g_sent
    assign sent_copy[k] = o_sync_maint[k].slot & ~o_sync_maint[k].zero;
  end

  assign zeroing = (state == SEQ_INIT);
  assign zero_last = zeroing & (scrub_ptr[MAINT_ADDR_W-1:1] == '1);
  assign run_slot = run_cur & period_end;
  assign stop_slot = ~run_cur & ~zeroing & ~start & (slot_count == '1);

  // A slot arms no new rewrite while a tile is armed for it, so every rewrite slot is followed
  // by a slot in which every tile scrubs.
  assign maint_nxt.slot = zeroing | run_slot | stop_slot;
  assign maint_nxt.zero = zeroing;
  assign maint_nxt.arm = ~zeroing & ~armed;
  assign maint_nxt.addr = scrub_ptr;

  always_comb begin
    slot_count_nxt = slot_count + 1'b1;
    if (run_cur || zeroing) begin
      slot_count_nxt = '0;
    end
  end

  // The pointer moves while the slot is in the output register. It holds when a tile is armed
  // for that slot or a memory command at the array input reaches the tiles with it, so a tile
  // that rewrites or loses its port reads the same address in the next slot.
  always_comb begin
    scrub_ptr_nxt = scrub_ptr;
    if (zeroing) begin
      scrub_ptr_nxt = scrub_ptr + MAINT_ADDR_W'(2);
    end else if (scrub_sent && !armed && !mem_req) begin
      scrub_ptr_nxt = scrub_ptr + 1'b1;
    end
  end

  assign o_scrub_advance = ~zeroing & scrub_sent & ~armed & ~mem_req;

  // STATE
  always_comb begin
    state_nxt = state;
    case (state)
      SEQ_INIT: begin
        if (zero_last) begin
          state_nxt = SEQ_CONFIG;
        end
      end
      SEQ_CONFIG: begin
        if (i_cfg.run_req && cfg_ok) begin
          state_nxt = SEQ_ARMED;
        end
      end
      SEQ_ARMED: begin
        if (i_strobe) begin
          state_nxt = SEQ_RUN;
        end else if (!i_cfg.run_req) begin
          state_nxt = SEQ_CONFIG;
        end
      end
      SEQ_RUN: begin
        if (!i_cfg.run_req) begin
          state_nxt = SEQ_STOPPING;
        end else if (i_strobe && (phase != '0)) begin
          state_nxt = SEQ_DRAIN;
        end
      end
      SEQ_DRAIN: begin
        if (!i_cfg.run_req) begin
          state_nxt = SEQ_STOPPING;
        end else if (stop_now) begin
          state_nxt = SEQ_ARMED;
        end
      end
      SEQ_STOPPING: begin
        if (!run_cur && !any_valid) begin
          state_nxt = SEQ_CONFIG;
        end
      end
      default: state_nxt = SEQ_INIT;
    endcase

    // soft reset
    if (i_soft_reset) begin
      unique case (state)
        SEQ_ARMED, SEQ_RUN, SEQ_DRAIN: state_nxt = SEQ_ARMED;
        SEQ_STOPPING: state_nxt = SEQ_CONFIG;
        default: state_nxt = state;
      endcase
    end
  end

  assign o_state     = state;
  assign o_mem_allow = (state == SEQ_CONFIG);

  // EXPECTED FRAME
  // Formed a cycle ahead from the next state and phase, and registered. It is not gated in a
  // soft-reset cycle, because the front end drops the classification of that cycle itself.
  assign expect_nxt  = (state_nxt == SEQ_RUN) & (phase_nxt == '0);
  assign o_expect    = expect_frame;

  // SYNC COPIES
  // A soft reset stops the tiles in the cycle it arrives, wherever they are in the period.
  logic soft_stop;
  logic sync_start_nxt;
  logic sync_stop_nxt;
  logic sync_period_nxt;

  assign soft_stop       = i_soft_reset & counting;
  assign sync_start_nxt  = start;
  assign sync_stop_nxt   = (stop_now & ~i_soft_reset) | soft_stop;
  assign sync_period_nxt = start | (boundary & run_cur & ~stop_now & ~i_soft_reset);

  // BANK BASE
  // The swap control gives the base of the period starting now, and holds it in between, so
  // the copies change only with a period sync.
  mem_addr_t base_nxt;

  assign base_nxt       = i_base;
  assign o_period_start = sync_period_nxt;
  assign o_start        = sync_start_nxt;
  assign o_tiles_stop   = sync_stop_nxt;

  // The tiles vote the copies. Each copy is its own kept process, because synthesis merges
  // identical flops of one process into a single flop that one upset would hit in all copies.
  for (genvar k = 0; k < 3; k++) begin : g_sync
    (* keep *)logic      start_r;
    (* keep *)logic      stop_r;
    (* keep *)logic      period_r;
    (* keep *)maint_t    maint_r;
    (* keep *)mem_addr_t base_r;

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        start_r  <= 1'b0;
        stop_r   <= 1'b0;
        period_r <= 1'b0;
        maint_r  <= '0;
        base_r   <= '0;
      end else begin
        start_r  <= sync_start_nxt;
        stop_r   <= sync_stop_nxt;
        period_r <= sync_period_nxt;
        maint_r  <= maint_nxt;
        base_r   <= base_nxt;
      end
    end

    assign o_sync_start[k]  = start_r;
    assign o_sync_stop[k]   = stop_r;
    assign o_sync_period[k] = period_r;
    assign o_sync_maint[k]  = maint_r;
    assign o_sync_base[k]   = base_r;
  end

  // EGRESS CAPTURE
  // Formed a cycle ahead from the next phase and run flags, and registered. A capture in the
  // soft-reset cycle is not gated, because the egress clears its captures in that cycle.
  logic run_cur_nxt;
  logic prev_ran_nxt;

  assign run_cur_nxt  = run_flags_nxt[0];
  assign prev_ran_nxt = (phase_nxt == '0) ? run_flags_nxt[0] : run_flags_nxt[1];
  // The frame captured with the timing of bank b is that of the period EGRESS_PERIODS of
  // bank b back, or one more when the capture wraps, and bank b applies when its token says
  // so. The refusals of the swap keep captures of the two banks apart.
  logic [1:0] cap0_bank;
  logic [1:0] cap1_bank;

  for (genvar b = 0; b < 2; b++) begin : g_cap
    assign cap0_bank[b] = (phase_nxt == cap0_phase[b]) &
        (cap0_wrap[b] ? prev_ran_nxt : run_cur_nxt) &
        (tokens_nxt[period_nxt - cap0_back[b]].bank == b[0]);
    assign cap1_bank[b] = (phase_nxt == cap1_phase[b]) &
        (cap1_wrap[b] ? prev_ran_nxt : run_cur_nxt) &
        (tokens_nxt[period_nxt - cap1_back[b]].bank == b[0]);
  end

  assign eg_cap_nxt[0] = |cap0_bank;
  assign eg_cap_nxt[1] = (|cap1_bank) | run_flags_nxt[2];  // late capture
  assign o_eg_cap = eg_cap;

  // TOKEN READ
  // The read is formed a cycle ahead from the next state and token table and leaves from a
  // register, so no input port reaches o_token or o_tok_rd. The frame is in flight up to the
  // cycle before its read, so an alarm or a stop in the read cycle does not reach the
  // token. A stop seen in the cycle before does, through the next state.
  logic             counting_nxt;
  logic       [1:0] read_bank;
  token_idx_t       read_idx;
  logic             tok_rd;

  assign counting_nxt = (state_nxt == SEQ_RUN) || (state_nxt == SEQ_DRAIN) ||
      (state_nxt == SEQ_STOPPING);

  // As for the captures, each bank reads the token of its own period back, and only when
  // that token is of the bank.
  for (genvar b = 0; b < 2; b++) begin : g_read
    assign read_bank[b] = counting_nxt & (phase_nxt == read_phase[b]) &
        (elapsed_nxt >= read_back[b]) & (tokens_nxt[period_nxt - read_back[b]].bank == b[0]);
  end

  always_comb begin
    read_nxt.rd = |read_bank;
    read_nxt.idx = period_nxt - (read_bank[1] ? read_back[1] : read_back[0]);
    read_nxt.token = tokens_nxt[read_nxt.idx];
    read_nxt.token.flags.invalid = read_nxt.token.flags.invalid |
        ((state_nxt == SEQ_STOPPING) & read_nxt.token.valid);
  end

  // A soft reset in the read cycle clears the table, and the egress drops the read.
  assign read_idx = read_r.idx;
  assign tok_rd   = read_r.rd;
  assign o_token  = read_r.token;
  assign o_tok_rd = tok_rd;

  // TOKEN TABLE
  // The front end registers its classification, so a period's token is written at phase 1.
  // The frame is in flight from phase 0, so the alarm of phase 0 is carried into it.
  token_t new_token;

  assign token_write              = counting & (phase == ii_t'(1));
  assign new_token.valid          = i_accept;
  assign new_token.bank           = i_bank;
  assign new_token.tag            = i_tag;
  assign new_token.flags.selftest = i_accept & i_selftest;
  assign new_token.flags.tag_gap  = i_accept & i_tag_gap;
  assign new_token.flags.ecc      = i_accept & alarm_prev;
  assign new_token.flags.invalid  = 1'b0;

  // A start or a soft reset clears the table with the active bank, so the timing of the
  // captures of periods before it is that of the active bank.
  token_table_t cleared;

  always_comb begin
    cleared = '0;
    for (int i = 0; i < TOKENS; i++) begin
      cleared[i].bank = i_bank;
    end
  end

  always_comb begin
    tokens_nxt = tokens;

    // read and free
    if (tok_rd) begin
      tokens_nxt[read_idx].valid = 1'b0;
    end

    // new period
    if (start) begin
      tokens_nxt = cleared;
    end
    if (token_write) begin
      tokens_nxt[period] = new_token;
    end

    // in-frame strobe
    if (i_inframe) begin
      tokens_nxt[period].flags.invalid = tokens_nxt[period].flags.invalid |
                                         tokens_nxt[period].valid;
    end

    // stopping and alarm
    for (int i = 0; i < TOKENS; i++) begin
      if (state == SEQ_STOPPING) begin
        tokens_nxt[i].flags.invalid = tokens_nxt[i].flags.invalid | tokens_nxt[i].valid;
      end
      if (i_alarm) begin
        tokens_nxt[i].flags.ecc = tokens_nxt[i].flags.ecc | tokens_nxt[i].valid;
      end
    end

    if (i_soft_reset) tokens_nxt = cleared;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic vote3(tmr_bit_t copies);
    return (copies[0] & copies[1]) | (copies[1] & copies[2]) | (copies[0] & copies[2]);
  endfunction

  a_token_read_before_rewrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) token_write |-> !tokens[period].valid);

  a_accept_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> token_write);

  a_read_from_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tok_rd |-> (o_token.valid == tokens[read_idx].valid) &&
      (o_token.tag == tokens[read_idx].tag));

  a_read_not_write_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (token_write && tok_rd) |-> (read_idx != period));

  a_egress_periods_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(state inside {SEQ_INIT, SEQ_CONFIG}) |->
      (i_bank_cfg[0].egress_periods <= EGRESS_PERIODS_W'(EGRESS_PERIODS_MAX)) &&
      (i_bank_cfg[1].egress_periods <= EGRESS_PERIODS_W'(EGRESS_PERIODS_MAX)));

  a_one_read_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(read_bank[0] && read_bank[1]));

  a_one_capture_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(cap0_bank[0] && cap0_bank[1]) && !(cap1_bank[0] && cap1_bank[1]));

  a_read_of_own_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_nxt.rd |-> read_bank[read_nxt.token.bank]);

  a_base_at_period_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_cur && (i_base != $past(
      i_base
  )) |-> sync_period_nxt);

  // Every period is read once, so consecutive reads since a start are of consecutive periods.
  logic       read_seen;
  token_idx_t read_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start || i_soft_reset) begin
      read_seen <= 1'b0;
      read_last <= '0;
    end else if (tok_rd) begin
      read_seen <= 1'b1;
      read_last <= read_idx;
    end
  end

  a_reads_in_frame_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tok_rd && read_seen && !o_tmr_mismatch |-> (read_idx == read_last + 1'b1));

  a_one_sync_per_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {sync_period_nxt, sync_stop_nxt}
  ));

  a_start_with_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sync_start_nxt |-> sync_period_nxt);

  // Checked by vote, so that it holds under an upset of one copy
  logic [2:0] sync_nxt_bits;
  logic [2:0] sync_vote;

  assign sync_nxt_bits = {sync_start_nxt, sync_stop_nxt, sync_period_nxt};
  assign sync_vote = {vote3(o_sync_start), vote3(o_sync_stop), vote3(o_sync_period)};

  a_sync_copies_vote :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (sync_vote == $past(
      sync_nxt_bits
  )));

  a_sync_every_running_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (boundary && run_cur) |-> (sync_period_nxt || sync_stop_nxt));

  a_maint_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (maint_nxt.slot && !zeroing) |=> !maint_nxt.slot [* 3]);

  a_no_slot_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !maint_nxt.slot);

  a_zeroing_walks_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) zeroing |-> !scrub_ptr[0]);

  a_phase_below_ii :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(state inside {SEQ_INIT, SEQ_CONFIG}) |-> (phase < i_cfg.ii));

  a_expect_in_phase_0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_expect == ((state == SEQ_RUN) && (phase == '0)));

  a_selftest_with_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_selftest |-> i_accept && $past(
      o_expect
  ));

  a_soft_reset_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_soft_reset && !o_tmr_mismatch |=> !any_valid && (run_flags == '0));

  a_accept_when_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> $past(
      o_expect || state == SEQ_ARMED
  ));

  a_cfg_static_outside_config :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(state inside {SEQ_INIT, SEQ_CONFIG}) && !($past(
      state
  ) inside {SEQ_INIT, SEQ_CONFIG}) && $stable(
      i_bank
  ) |-> $stable(
      {i_cfg.ii, active_cfg.egress_periods, active_cfg.egress_step}
  ));
`endif

endmodule
