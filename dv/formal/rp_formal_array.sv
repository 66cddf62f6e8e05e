// Formal harness of a small array: tile steps and reads follow the syncs under one upset.
module rp_formal_array
  import rp_pkg::*;
#(
    parameter int ROWS        = 2,
    parameter int COLS        = 2,
    parameter int II_MIN      = 8,
    parameter int II          = 8,
    parameter int UPSET_W     = 12,
    parameter int SYNC_UPSETS = 9    // upset_sel 1 to 9 flip sync copies, the next ones base copies
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_go,
    input logic                         i_halt,
    input logic                         i_bank_write,
    input logic                         i_bank,
    input logic                         i_base_move,  // a running period sync carries a new base
    input mem_addr_t                    i_base,
    input logic     [2*(ROWS+COLS)-1:0] i_edge_valid,
    input link_t    [2*(ROWS+COLS)-1:0] i_edge_data,
    input mem_cmd_t                     i_mem_cmd,
    input logic     [        MEM_W-1:0] i_mem_wdata,
    input logic                         i_stop_slot,  // a stopped array may take a slot
    input logic                         i_maint_arm,
    input logic     [ MAINT_ADDR_W-1:0] i_maint_addr,
    input logic     [      UPSET_W-1:0] upset_sel
);

  localparam int TILE_COUNT = ROWS * COLS;

  // SYNC SOURCE
  // Start when stopped, a period sync at every phase 0, and a stop at any phase because a
  // soft reset stops the tiles wherever they are.
  logic            run_r;
  ii_t             phase_r;
  logic            start;
  logic            stop;
  logic            period;
  logic [2:0][2:0] sync_copy;  // start, stop, period
  logic [2:0][2:0] sync_flip;
  logic            base_moved_r;

  assign start  = !run_r && i_go && !base_moved_r;
  assign stop   = run_r && i_halt;
  assign period = start || (run_r && !i_halt && (phase_r == '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r   <= 1'b0;
      phase_r <= '0;
    end else if (start) begin
      run_r   <= 1'b1;
      phase_r <= ii_t'(1);
    end else if (stop) begin
      run_r   <= 1'b0;
      phase_r <= '0;
    end else if (run_r) begin
      phase_r <= (phase_r == ii_t'(II - 1)) ? '0 : phase_r + 1'b1;
    end
  end

  // One value of upset_sel flips one copy of the sequencer's sync registers.
  for (genvar s = 0; s < 3; s++) begin : g_sync
    for (genvar k = 0; k < 3; k++) begin : g_copy
      assign sync_flip[s][k] = (upset_sel == UPSET_W'(3 * s + k + 1));
    end
  end

  assign sync_copy[0] = {3{start}} ^ sync_flip[0];
  assign sync_copy[1] = {3{stop}} ^ sync_flip[1];
  assign sync_copy[2] = {3{period}} ^ sync_flip[2];

  // BASE SOURCE
  // The bank is written only while the array is stopped and never in a start cycle. The base
  // then moves at least a cycle ahead of the next start, as it does in the sequencer. A running
  // period sync may carry any new base with it, as the prologue steps of a swap do.
  logic            bank_write;
  mem_addr_t       base_r;
  mem_addr_t       base_now;
  mem_addr_t [2:0] base_copy;
  mem_addr_t [2:0] base_flip;

  assign bank_write = !run_r && !i_go && i_bank_write;
  assign base_now   = (period && !start && i_base_move) ? i_base : base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r       <= '0;
      base_moved_r <= 1'b0;
    end else begin
      base_r       <= bank_write ? {i_bank, (MEM_ADDR_W - 1)'(0)} : base_now;
      base_moved_r <= bank_write;
    end
  end

  for (genvar k = 0; k < 3; k++) begin : g_base_copy
    for (genvar b = 0; b < MEM_ADDR_W; b++) begin : g_bit
      assign base_flip[k][b] = (upset_sel == UPSET_W'(SYNC_UPSETS + MEM_ADDR_W * k + b + 1));
    end
    assign base_copy[k] = base_now ^ base_flip[k];
  end

  // MAINTENANCE SOURCE
  // A running array gets the slot in the last phase of each period, which the tiles see in
  // their reserved step. A stopped array may take a slot in any cycle without a start, and
  // every slot is followed by at least three cycles without one. The zeroing walk after reset
  // is not modelled, so the zero flag is held low.
  logic       maint_slot;
  logic [1:0] slot_gap_r;
  maint_t     maint;

  assign maint_slot = run_r ? (phase_r == ii_t'(II - 1))
                             : (i_stop_slot && !i_go && (slot_gap_r == '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_gap_r <= '0;
    end else if (maint_slot) begin
      slot_gap_r <= 2'd3;
    end else if (slot_gap_r != '0) begin
      slot_gap_r <= slot_gap_r - 1'b1;
    end
  end

  assign maint.slot = maint_slot;
  assign maint.zero = 1'b0;
  assign maint.arm  = i_maint_arm;
  assign maint.addr = i_maint_addr;

  // ARRAY
  logic  [ROWS-1:0] egress_valid;
  link_t [ROWS-1:0] egress_data;
  logic             lockstep_err;
  logic             running;

  /* verilator lint_off PINCONNECTEMPTY */
  rp_array #(
      .ROWS  (ROWS),
      .COLS  (COLS),
      .II_MIN(II_MIN)
  ) u_array (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_edge_valid  (i_edge_valid),
      .i_edge_data   (i_edge_data),
      .o_egress_valid(egress_valid),
      .o_egress_data (egress_data),
      .i_sync_start  (sync_copy[0]),
      .i_sync_stop   (sync_copy[1]),
      .i_sync_period (sync_copy[2]),
      .i_sync_maint  ({3{maint}}),
      .i_sync_base   (base_copy),
      .i_ii          (ii_t'(II)),
      .i_mem_cmd     ({3{i_mem_cmd}}),
      .i_mem_wdata   (i_mem_wdata),
      .o_mem_done    (),
      .o_mem_refused (),
      .o_mem_rdata   (),
      .o_mem_ce      (),
      .o_mem_ue      (),
      .o_alarm       (),
      .o_exec_ce     (),
      .o_scrub_ce    (),
      .o_scrub_ue    (),
      .o_scrub_ue_addr(),
      .o_scrub_ue_mem(),
      .o_scrub_ue_tile(),
      .o_stuck       (),
      .o_lockstep_err(lockstep_err),
      .o_maint_armed (),
      .o_mem_req     (),
      .o_tmr_mismatch(),
      .o_running     (running)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ENVIRONMENT
  logic first_r = 1'b1;
  logic upset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    first_r      <= 1'b0;
    upset_seen_r <= upset_seen_r || (upset_sel != '0);
  end

  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    if (upset_seen_r) begin
      assume (upset_sel == '0);
    end
  end

  // REFERENCE STEP
  // The tiles see the syncs one register later. Running, the step wraps at II and reloads to
  // 1 after a sync. Stopped, it rests at 0.
  logic  start_seen_r;
  logic  stop_seen_r;
  logic  period_seen_r;
  logic  sync_seen;
  logic  expected_run_r;
  step_t expected_step_r;
  logic  expected_running;

  assign sync_seen        = start_seen_r || stop_seen_r || period_seen_r;
  assign expected_running = expected_run_r || start_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_seen_r    <= 1'b0;
      stop_seen_r     <= 1'b0;
      period_seen_r   <= 1'b0;
      expected_run_r  <= 1'b0;
      expected_step_r <= '0;
    end else begin
      start_seen_r  <= start;
      stop_seen_r   <= stop;
      period_seen_r <= period;
      if (expected_run_r) begin
        if (sync_seen) begin
          expected_step_r <= step_t'(1);
          expected_run_r  <= !stop_seen_r;
        end else begin
          expected_step_r <= (32'(expected_step_r) == II - 1) ? '0 : expected_step_r + 1'b1;
        end
      end else if (start_seen_r && !stop_seen_r) begin
        expected_run_r  <= 1'b1;
        expected_step_r <= step_t'(1);
      end else begin
        expected_step_r <= '0;
      end
    end
  end

  // REFERENCE READ
  // Every read of a period must use the base sent with its start or period sync. A read leaves
  // a cycle ahead of its issue, so it is checked in the next cycle against the step issued
  // then, which is 0 after a sync and the reference step otherwise.
  logic      [TILE_COUNT-1:0] tile_rd_en;
  mem_addr_t [TILE_COUNT-1:0] tile_rd_addr;
  logic      [TILE_COUNT-1:0] read_en_r;
  mem_addr_t [TILE_COUNT-1:0] read_addr_r;
  mem_addr_t                  period_base_r;
  mem_addr_t                  expected_addr;
  logic                       expected_read;

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      assign tile_rd_en[r*COLS+c]   = u_array.g_row[r].g_col[c].u_tile.rd_en;
      assign tile_rd_addr[r*COLS+c] = u_array.g_row[r].g_col[c].u_tile.rd_addr;
    end
  end

  assign expected_addr = period_base_r + (sync_seen ? '0 : mem_addr_t'(expected_step_r));
  assign expected_read = expected_running && !stop_seen_r &&
                         (sync_seen || (32'(expected_step_r) != II - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_base_r <= '0;
      read_en_r     <= '0;
    end else begin
      if (start || period) period_base_r <= base_now;
      read_en_r <= tile_rd_en;
    end
    read_addr_r <= tile_rd_addr;
  end

  // ASSERTIONS
  // A stop away from phase 0 is a soft reset, which the tiles report as a lockstep error
  // two cycles later at the array output.
  logic       after_reset_r = 1'b0;
  logic [1:0] soft_stop_r = '0;

  always_ff @(posedge i_clk) begin
    after_reset_r <= i_rst_n;
    soft_stop_r   <= {soft_stop_r[0], stop && (phase_r != '0)};
  end

  always_comb begin
    if (after_reset_r) begin
      for (int t = 0; t < TILE_COUNT; t++) begin
        assert (u_array.tile_step[t] == expected_step_r);
        assert (u_array.tile_running[t] == expected_running);
      end
      assert (running == expected_running);
      for (int t = 0; t < TILE_COUNT; t++) begin
        assert (read_en_r[t] == expected_read);
        if (read_en_r[t]) begin
          assert (read_addr_r[t] == expected_addr);
        end
      end
      assert (!lockstep_err || soft_stop_r[1]);
    end
  end

  // COVER
  logic sync_upset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    sync_upset_seen_r <= sync_upset_seen_r ||
                         (run_r && (upset_sel != '0) && (upset_sel <= UPSET_W'(SYNC_UPSETS)));
  end

  always_comb begin
    cover (after_reset_r && sync_upset_seen_r && period_seen_r && expected_run_r);
    cover (after_reset_r && read_en_r[0] && read_addr_r[0][MEM_ADDR_W-1]);
  end

endmodule
