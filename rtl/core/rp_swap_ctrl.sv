// Active program bank, swap to the shadow bank at a period boundary, and shadow bank health.
module rp_swap_ctrl
  import rp_pkg::*;
  import rp_reg_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_soft_reset,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                       i_cfg,            // ii
    input  bank_cfg_t  [          1:0] i_bank_cfg,       // voted settings of both banks
    /* verilator lint_on UNUSEDSIGNAL */
    input  seq_state_e                 i_state,
    input  logic                       i_period_start,   // running period sync formed now
    input  logic                       i_start,          // that period start is a start
    input  logic                       i_tiles_stop,     // stop sync formed now
    input  logic                       i_scrub_advance,  // scrub pointer moves on now
    input  logic                       i_scrub_ue,       // double error found by scrub
    input  mem_addr_t                  i_scrub_ue_addr,  // MSB the bank
    input  logic                       i_scrub_ue_mem,   // 0 schedule, 1 weight
    input  logic       [TILE_ID_W-1:0] i_scrub_ue_tile,  // lowest tile that found it
    input  logic                       i_wr,
    input  reg_addr_t                  i_addr,
    input  reg_data_t                  i_wdata,
    input  logic                       i_swap_req,       // SWAP bit 0, strobe in S
    input  logic                       i_fault_clr,      // SWAP bit 1, strobe in S
    input  logic       [          1:0] i_bank_wr,        // host write to bank b
    input  logic                       i_mem_busy,       // a host memory command in progress
    output logic                       o_bank,
    output mem_addr_t                  o_base,           // base of the period starting now
    output logic                       o_bank_fits,
    output logic                       o_busy,
    output logic                       o_refused,        // cycle after a refused BANK write
    output reg_data_t                  o_rdata,          // cycle after i_addr
    output logic                       o_rhit,           // cycle after i_addr
    output logic                       o_tmr_mismatch
);

  localparam int PRODUCT_W = II_W + PROLOGUE_W;  // PROLOGUE * II and (PROLOGUE + 1) * II
  localparam int TIME_W = PRODUCT_W + 1;  // II * EGRESS_PERIODS + EGRESS_STEP, and II more
  localparam int POSITION_W = 4;  // prologue periods plus the two of the back end
  localparam int CLEAN_W = $clog2(CLEAN_PASS + 1);
  localparam int COUNT_W = REG_DATA_W;

  typedef logic [PRODUCT_W-1:0] product_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic [POSITION_W-1:0] position_t;
  typedef logic [CLEAN_W-1:0] clean_count_t;
  typedef logic [SWAP_REASONS-1:0] reasons_t;

  typedef struct packed {
    logic      pending;
    logic      in_progress;
    position_t position;     // period of the swap, the boundary being 1
    logic      cancelled;
    logic      taken;
  } swap_t;

  typedef struct packed {
    clean_count_t scrubbed;  // scrub advances since the last host write, saturating
    logic         no_ue;     // no double error found since that write
  } clean_t;

  // Checks of bank b, the pairing ones with b active and the other bank shadow
  typedef struct packed {
    logic fits;      // program fits the bank
    logic no_fit;    // as shadow, does not fit or leaves its egress too late
    logic source;    // shadow SOURCE_ID differs from the active KERNEL_ID
    logic short_prologue;  // shadow prologue shorter than the active egress periods
    logic early;     // shadow egress too early after the active one
  } checks_t;

  typedef struct packed {
    logic                 valid;
    mem_addr_t            addr;
    logic                 mem;
    logic [TILE_ID_W-1:0] tile;
  } fault_t;

  // II times a three-bit count, by shift and add
  function automatic product_t times_ii(input logic [2:0] count, input ii_t ii);
    product_t sum;
    sum = '0;
    if (count[0]) sum = sum + product_t'(ii);
    if (count[1]) sum = sum + (product_t'(ii) << 1);
    if (count[2]) sum = sum + (product_t'(ii) << 2);
    return sum;
  endfunction

  // VOTED STATE
  // verilator lint_off PINCONNECTEMPTY
  // Only the voted value of the triplicated registers is used.
  logic                      bank;
  logic                      bank_nxt;
  logic                      bank_mismatch;
  swap_t                     swap;
  swap_t                     swap_nxt;
  logic                      swap_mismatch;
  mem_addr_t                 base;
  mem_addr_t                 base_nxt;
  logic                      base_mismatch;
  reasons_t                  refused;
  reasons_t                  refused_nxt;
  logic                      refused_mismatch;
  logic      [  COUNT_W-1:0] swap_count;
  logic      [  COUNT_W-1:0] swap_count_nxt;
  logic                      count_mismatch;
  clean_t    [MEM_BANKS-1:0] clean;
  clean_t    [MEM_BANKS-1:0] clean_nxt;
  logic                      clean_mismatch;
  fault_t                    fault;
  fault_t                    fault_nxt;
  logic                      fault_mismatch;
  checks_t   [MEM_BANKS-1:0] checks;
  checks_t   [MEM_BANKS-1:0] checks_nxt;
  logic                      checks_mismatch;

  rp_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(BANK_RESET[0])
  ) u_bank (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (bank_nxt),
      .o_q       (bank),
      .o_copy    (),
      .o_mismatch(bank_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH($bits(swap_t))
  ) u_swap (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (swap_nxt),
      .o_q       (swap),
      .o_copy    (),
      .o_mismatch(swap_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH(MEM_ADDR_W)
  ) u_base (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (base_nxt),
      .o_q       (base),
      .o_copy    (),
      .o_mismatch(base_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH(SWAP_REASONS)
  ) u_refused (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (refused_nxt),
      .o_q       (refused),
      .o_copy    (),
      .o_mismatch(refused_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH(COUNT_W)
  ) u_count (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (swap_count_nxt),
      .o_q       (swap_count),
      .o_copy    (),
      .o_mismatch(count_mismatch)
  );

  // Reset leaves both banks clean, as the end of INIT does.
  rp_tmr_reg #(
      .WIDTH      ($bits(clean)),
      .RESET_VALUE({MEM_BANKS{clean_t'({clean_count_t'(CLEAN_PASS), 1'b1})}})
  ) u_clean (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (clean_nxt),
      .o_q       (clean),
      .o_copy    (),
      .o_mismatch(clean_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH($bits(fault_t))
  ) u_fault (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (fault_nxt),
      .o_q       (fault),
      .o_copy    (),
      .o_mismatch(fault_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH($bits(checks))
  ) u_checks (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (checks_nxt),
      .o_q       (checks),
      .o_copy    (),
      .o_mismatch(checks_mismatch)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_tmr_mismatch = bank_mismatch | swap_mismatch | base_mismatch | refused_mismatch |
      count_mismatch | clean_mismatch | fault_mismatch | checks_mismatch;

  // BANK SETTINGS
  logic      shadow;
  /* verilator lint_off UNUSEDSIGNAL */
  bank_cfg_t active_cfg;  // prologue only
  /* verilator lint_on UNUSEDSIGNAL */

  assign shadow     = ~bank;
  assign active_cfg = i_bank_cfg[bank];

  // SWAP CHECKS
  // Formed for each bank and registered ahead of the bank select, so a check read in any
  // cycle describes the settings of the cycle before under the bank of this cycle. The
  // settings change only by host writes, which reach the block many cycles apart.
  product_t [MEM_BANKS-1:0] kernel;
  time_t    [MEM_BANKS-1:0] egress_time;

  for (genvar b = 0; b < MEM_BANKS; b++) begin : g_checks
    localparam int OTHER = 1 - b;

    assign kernel[b] = times_ii(i_bank_cfg[b].prologue, i_cfg.ii);
    assign egress_time[b] = time_t'(times_ii(
        i_bank_cfg[b].egress_periods, i_cfg.ii
    )) + time_t'(i_bank_cfg[b].egress_step);

    assign checks_nxt[b].fits = (time_t'(kernel[b]) + time_t'(i_cfg.ii) <= time_t'(BANK_DEPTH));
    assign checks_nxt[b].no_fit = !checks_nxt[b].fits || (time_t'(i_bank_cfg[b].egress_step) +
        time_t'(EGRESS_STEP_MARGIN) > time_t'(i_cfg.ii));
    assign checks_nxt[b].source = (i_bank_cfg[OTHER].source_id != i_bank_cfg[b].kernel_id);
    assign checks_nxt[b].short_prologue = (EGRESS_PERIODS_W'(i_bank_cfg[OTHER].prologue) <
        i_bank_cfg[b].egress_periods);
    assign checks_nxt[b].early = (egress_time[OTHER] + time_t'(i_cfg.ii) <
        egress_time[b] + time_t'(EGRESS_SPACING));
  end

  // CLEAN STATE
  logic [MEM_BANKS-1:0] bank_clean;
  logic                 shadow_clean;
  logic                 ue_bank;
  logic                 ue_shadow;

  for (genvar b = 0; b < MEM_BANKS; b++) begin : g_clean
    assign bank_clean[b] = clean[b].no_ue & (clean[b].scrubbed == clean_count_t'(CLEAN_PASS));
  end

  assign shadow_clean = bank_clean[shadow];
  assign ue_bank      = i_scrub_ue_addr[MEM_ADDR_W-1];
  assign ue_shadow    = i_scrub_ue & (ue_bank == shadow);

  // A double error found in the cycle of a host write counts against the bank, because the
  // write may not have covered the failing word.
  always_comb begin
    clean_nxt = clean;
    for (int b = 0; b < MEM_BANKS; b++) begin
      if (i_scrub_advance && (clean[b].scrubbed != clean_count_t'(CLEAN_PASS))) begin
        clean_nxt[b].scrubbed = clean[b].scrubbed + 1'b1;
      end
      if (i_bank_wr[b]) begin
        clean_nxt[b].scrubbed = '0;
        clean_nxt[b].no_ue    = 1'b1;
      end
      if (i_scrub_ue && (ue_bank == b[0])) begin
        clean_nxt[b].no_ue = 1'b0;
      end
      if (i_state == SEQ_INIT) begin
        clean_nxt[b] = '{scrubbed: clean_count_t'(CLEAN_PASS), no_ue: 1'b1};
      end
    end
  end

  // FAULT RECORD
  always_comb begin
    fault_nxt = fault;
    if (i_fault_clr) begin
      fault_nxt.valid = 1'b0;
    end
    if (ue_shadow && !fault_nxt.valid) begin
      fault_nxt = '{
          valid: 1'b1,
          addr: i_scrub_ue_addr,
          mem: i_scrub_ue_mem,
          tile: i_scrub_ue_tile
      };
    end
  end

  // REQUEST
  logic     running;
  logic     busy;
  reasons_t reasons;
  logic     accept;
  logic     take;
  logic     cancel;
  logic     prologue_step;
  logic     back_end_done;

  assign running = (i_state == SEQ_RUN);
  assign busy    = swap.pending | swap.in_progress;

  always_comb begin
    reasons                         = '0;
    reasons[SWAP_REFUSED_NOT_RUN]   = ~running;
    reasons[SWAP_REFUSED_BUSY]      = busy | i_mem_busy;
    reasons[SWAP_REFUSED_SOURCE]    = checks[bank].source;
    reasons[SWAP_REFUSED_SHORT]     = checks[bank].short_prologue;
    reasons[SWAP_REFUSED_FIT]       = checks[shadow].no_fit;
    reasons[SWAP_REFUSED_EARLY]     = checks[bank].early;
    reasons[SWAP_REFUSED_NOT_CLEAN] = ~shadow_clean;
  end

  assign accept = i_swap_req & (reasons == '0);

  // The boundary is the first running period start in RUN after the request. A start from
  // ARMED never takes a swap, because no swap can be pending outside RUN.
  assign take = swap.pending & i_period_start & running & ~i_start & ~i_soft_reset;
  assign cancel = swap.pending & ~take & (~running | i_soft_reset | ue_shadow);

  // Period k of the swap runs prologue word (k - 1) * II, and from PROLOGUE + 1 the kernel.
  // Two more periods cover the back end of the last frame of the old bank.
  assign prologue_step = swap.in_progress & (swap.position <= position_t'(active_cfg.prologue));
  assign back_end_done = (swap.position == position_t'(active_cfg.prologue) + position_t'(2));

  always_comb begin
    swap_nxt       = swap;
    refused_nxt    = refused;
    swap_count_nxt = swap_count;

    if (i_swap_req) begin
      refused_nxt = reasons;
    end
    if (accept) begin
      swap_nxt.pending   = 1'b1;
      swap_nxt.cancelled = 1'b0;
      swap_nxt.taken     = 1'b0;
    end

    if (take) begin
      swap_nxt.pending     = 1'b0;
      swap_nxt.in_progress = 1'b1;
      swap_nxt.position    = position_t'(1);
      swap_nxt.taken       = 1'b1;
      swap_count_nxt       = swap_count + 1'b1;
    end else if (swap.in_progress && i_period_start && !i_start) begin
      swap_nxt.position = swap.position + 1'b1;
      if (back_end_done) begin
        swap_nxt.in_progress = 1'b0;
        swap_nxt.position    = '0;
      end
    end

    if (cancel) begin
      swap_nxt.pending   = 1'b0;
      swap_nxt.cancelled = 1'b1;
    end
    if (i_tiles_stop || i_soft_reset) begin
      swap_nxt.in_progress = 1'b0;
      swap_nxt.position    = '0;
    end
  end

  // ACTIVE BANK
  logic bank_sel;
  logic bank_we;
  logic bank_refused_nxt;

  assign bank_sel = (i_addr == ADDR_BANK);
  assign bank_we = i_wr & bank_sel & (i_state == SEQ_CONFIG) & (32'(i_wdata) < MEM_BANKS);
  assign bank_refused_nxt = i_wr & bank_sel & ~bank_we;

  always_comb begin
    bank_nxt = bank;
    if (bank_we) begin
      bank_nxt = i_wdata[0];
    end
    if (take) begin
      bank_nxt = shadow;
    end
  end

  // BASE
  // Outside a swap the base follows the kernel of the active bank, which changes only in
  // CONFIG, so a start finds it long settled.
  mem_addr_t kernel_base;
  mem_addr_t period_base;

  assign kernel_base = {bank, (MEM_ADDR_W - 1)'(kernel[bank])};

  always_comb begin
    period_base = base;
    if (take) begin
      period_base = {shadow, (MEM_ADDR_W - 1)'(0)};
    end else if (i_period_start && !i_start && prologue_step) begin
      period_base = base + mem_addr_t'(i_cfg.ii);
    end
  end

  assign o_base = period_base;

  always_comb begin
    base_nxt = kernel_base;
    if (take || (swap.in_progress && !i_tiles_stop && !i_soft_reset)) begin
      base_nxt = period_base;
    end
  end

  // REFUSAL PULSE
  logic refused_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refused_r <= 1'b0;
    end else begin
      refused_r <= bank_refused_nxt;
    end
  end

  // READ MUX
  // Registered like the other owners, in single flops loaded every cycle.
  reg_data_t rdata;
  logic      rhit;
  reg_data_t status;
  reg_data_t rdata_r;
  logic      rhit_r;

  always_comb begin
    status                          = '0;
    status[SWAP_STATUS_PENDING]     = swap.pending;
    status[SWAP_STATUS_IN_PROGRESS] = swap.in_progress;
    status[SWAP_STATUS_BANK]        = bank;
    status[SWAP_STATUS_CLEAN]       = shadow_clean;
    status[SWAP_STATUS_CANCELLED]   = swap.cancelled;
    status[SWAP_STATUS_TAKEN]       = swap.taken;
    status[SWAP_STATUS_FAULT]       = fault.valid;
  end

  always_comb begin
    rdata = '0;
    rhit  = 1'b1;
    case (i_addr)
      ADDR_BANK:         rdata = REG_DATA_W'(bank);
      ADDR_SWAP_STATUS:  rdata = status;
      ADDR_SWAP_REFUSED: rdata = REG_DATA_W'(refused);
      ADDR_SWAP_COUNT:   rdata = swap_count;
      ADDR_FAULT_ADDR:   rdata = REG_DATA_W'(fault.addr);
      ADDR_FAULT_WHERE: begin
        rdata[FAULT_WHERE_TILE_LSB+:TILE_ID_W] = fault.tile;
        rdata[FAULT_WHERE_MEM]                 = fault.mem;
      end
      default:           rhit = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
      rhit_r  <= 1'b0;
    end else begin
      rdata_r <= rdata;
      rhit_r  <= rhit;
    end
  end

  // OUTPUTS
  assign o_bank      = bank;
  assign o_bank_fits = checks[bank].fits;
  assign o_busy      = busy;
  assign o_refused   = refused_r;
  assign o_rdata     = rdata_r;
  assign o_rhit      = rhit_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_swap_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(swap.pending && swap.in_progress));

  a_pending_only_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      swap.pending && !o_tmr_mismatch |-> $past(
      running
  ));

  a_bank_flips_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bank != $past(
      bank
  )) && !$past(
      o_tmr_mismatch
  ) |-> $past(
      take || bank_we
  ));

  a_base_moves_at_period_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      swap.in_progress
  ) && swap.in_progress && (base != $past(
      base
  )) && !$past(
      o_tmr_mismatch
  ) |-> $past(
      i_period_start
  ));

  a_base_in_active_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bank == $past(
      bank
  )) && !o_tmr_mismatch |-> (base[MEM_ADDR_W-1] == bank));

  a_prologue_reaches_kernel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      swap.in_progress && (swap.position > position_t'(active_cfg.prologue)) &&
      !o_tmr_mismatch |-> (base == kernel_base));

  a_no_take_when_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap_req && (reasons != '0) |=> !$rose(
      swap.pending
  ));
`endif

endmodule
