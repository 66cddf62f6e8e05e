// ROWS x COLS grid of tiles joined by the static network, with the array-level event ORs.
module rp_array
  import rp_pkg::link_t;
  import rp_pkg::step_t;
  import rp_pkg::ii_t;
  import rp_pkg::tmr_bit_t;
  import rp_pkg::maint_t;
  import rp_pkg::mem_addr_t;
  import rp_pkg::mem_cmd_t;
  import rp_pkg::MEM_W;
  import rp_pkg::TILE_ID_W;
  import rp_sched_pkg::SCHED_DATA_W;
  import rp_sched_pkg::SCHED_ECC_W;
  import rp_sched_pkg::WGT_DATA_W;
  import rp_sched_pkg::WGT_ECC_W;
  import rp_pkg::DIRS;
  import rp_pkg::DIR_N;
  import rp_pkg::DIR_E;
  import rp_pkg::DIR_S;
  import rp_pkg::DIR_W;
  import rp_pkg::II_MIN_DEFAULT;
#(
    parameter int ROWS   = rp_pkg::ROWS,
    parameter int COLS   = rp_pkg::COLS,
    parameter int II_MIN = II_MIN_DEFAULT
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic      [2*(ROWS+COLS)-1:0] i_edge_valid,
    input  link_t     [2*(ROWS+COLS)-1:0] i_edge_data,
    output logic      [         ROWS-1:0] o_egress_valid,
    output link_t     [         ROWS-1:0] o_egress_data,
    input  tmr_bit_t                      i_sync_start,
    input  tmr_bit_t                      i_sync_stop,
    input  tmr_bit_t                      i_sync_period,
    input  maint_t    [              2:0] i_sync_maint,
    input  mem_addr_t [              2:0] i_sync_base,
    input  ii_t                           i_ii,
    input  mem_cmd_t  [              2:0] i_mem_cmd,
    input  logic      [        MEM_W-1:0] i_mem_wdata,
    output logic                          o_mem_done,
    output logic                          o_mem_refused,
    output logic      [        MEM_W-1:0] o_mem_rdata,
    output logic                          o_mem_ce,
    output logic                          o_mem_ue,
    output logic                          o_alarm,
    output logic                          o_exec_ce,
    output logic                          o_scrub_ce,
    output logic                          o_scrub_ue,
    output mem_addr_t                     o_scrub_ue_addr,  // with o_scrub_ue
    output logic                          o_scrub_ue_mem,
    output logic      [    TILE_ID_W-1:0] o_scrub_ue_tile,
    output logic                          o_stuck,
    output logic                          o_lockstep_err,
    output tmr_bit_t                      o_maint_armed,
    output tmr_bit_t                      o_mem_req,        // command copies that take a slot
    output logic                          o_tmr_mismatch,
    output logic                          o_running
);

  localparam int TILE_COUNT = ROWS * COLS;
  localparam int LINK_N = ROWS;  // input links: W of column 0, N of row 0, E of the last
  localparam int LINK_E = ROWS + COLS;  // column, S of the last row
  localparam int LINK_S = 2 * ROWS + COLS;

  // TILE SIGNALS
  logic      [      ROWS-1:0][ COLS-1:0][DIRS-1:0] link_in_valid;
  link_t     [      ROWS-1:0][ COLS-1:0][DIRS-1:0] link_in_data;
  logic      [      ROWS-1:0][ COLS-1:0][DIRS-1:0] link_out_valid;
  link_t     [      ROWS-1:0][ COLS-1:0][DIRS-1:0] link_out_data;

  logic      [TILE_COUNT-1:0]                      tile_mem_done;
  logic      [TILE_COUNT-1:0]                      tile_mem_refused;
  logic      [TILE_COUNT-1:0][MEM_W-1:0]           tile_mem_code;
  logic      [TILE_COUNT-1:0]                      tile_mem_wgt;
  logic      [TILE_COUNT-1:0]                      tile_exec_ue;
  logic      [TILE_COUNT-1:0]                      tile_exec_ce;
  logic      [TILE_COUNT-1:0]                      tile_scrub_ce;
  logic      [TILE_COUNT-1:0]                      tile_scrub_ue;
  mem_addr_t [TILE_COUNT-1:0]                      tile_scrub_ue_addr;
  logic      [TILE_COUNT-1:0]                      tile_scrub_ue_mem;
  tmr_bit_t  [TILE_COUNT-1:0]                      tile_mem_wait;
  logic      [TILE_COUNT-1:0]                      tile_stuck;
  logic      [TILE_COUNT-1:0][      2:0]           tile_armed;
  logic      [TILE_COUNT-1:0]                      tile_lockstep_err;
  logic      [TILE_COUNT-1:0]                      tile_tmr_mismatch;
  logic      [TILE_COUNT-1:0]                      tile_running;
  step_t     [TILE_COUNT-1:0]                      tile_step;

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      localparam int ID = r * COLS + c;

      // LINK WIRING
      if (r == 0) begin : g_north_edge
        assign link_in_valid[r][c][DIR_N] = i_edge_valid[LINK_N+c];
        assign link_in_data[r][c][DIR_N]  = i_edge_data[LINK_N+c];
      end else begin : g_north
        assign link_in_valid[r][c][DIR_N] = link_out_valid[r-1][c][DIR_S];
        assign link_in_data[r][c][DIR_N]  = link_out_data[r-1][c][DIR_S];
      end

      if (r == ROWS - 1) begin : g_south_edge
        assign link_in_valid[r][c][DIR_S] = i_edge_valid[LINK_S+c];
        assign link_in_data[r][c][DIR_S]  = i_edge_data[LINK_S+c];
      end else begin : g_south
        assign link_in_valid[r][c][DIR_S] = link_out_valid[r+1][c][DIR_N];
        assign link_in_data[r][c][DIR_S]  = link_out_data[r+1][c][DIR_N];
      end

      if (c == 0) begin : g_west_edge
        assign link_in_valid[r][c][DIR_W] = i_edge_valid[r];
        assign link_in_data[r][c][DIR_W]  = i_edge_data[r];
      end else begin : g_west
        assign link_in_valid[r][c][DIR_W] = link_out_valid[r][c-1][DIR_E];
        assign link_in_data[r][c][DIR_W]  = link_out_data[r][c-1][DIR_E];
      end

      if (c == COLS - 1) begin : g_east_edge
        assign link_in_valid[r][c][DIR_E] = i_edge_valid[LINK_E+r];
        assign link_in_data[r][c][DIR_E]  = i_edge_data[LINK_E+r];
      end else begin : g_east
        assign link_in_valid[r][c][DIR_E] = link_out_valid[r][c+1][DIR_W];
        assign link_in_data[r][c][DIR_E]  = link_out_data[r][c+1][DIR_W];
      end

      // TILE
      rp_tile #(
          .TILE_ID(ID),
          .II_MIN (II_MIN)
      ) u_tile (
          .i_clk          (i_clk),
          .i_rst_n        (i_rst_n),
          .i_link_valid   (link_in_valid[r][c]),
          .i_link_data    (link_in_data[r][c]),
          .o_link_valid   (link_out_valid[r][c]),
          .o_link_data    (link_out_data[r][c]),
          .i_sync_start   (i_sync_start),
          .i_sync_stop    (i_sync_stop),
          .i_sync_period  (i_sync_period),
          .i_sync_maint   (i_sync_maint),
          .i_sync_base    (i_sync_base),
          .i_ii           (i_ii),
          .i_mem_cmd      (i_mem_cmd),
          .i_mem_wdata    (i_mem_wdata),
          .o_mem_done     (tile_mem_done[ID]),
          .o_mem_refused  (tile_mem_refused[ID]),
          .o_mem_code     (tile_mem_code[ID]),
          .o_mem_wgt      (tile_mem_wgt[ID]),
          .o_exec_ue      (tile_exec_ue[ID]),
          .o_exec_ce      (tile_exec_ce[ID]),
          .o_scrub_ce     (tile_scrub_ce[ID]),
          .o_scrub_ue     (tile_scrub_ue[ID]),
          .o_scrub_ue_addr(tile_scrub_ue_addr[ID]),
          .o_scrub_ue_mem (tile_scrub_ue_mem[ID]),
          .o_stuck        (tile_stuck[ID]),
          .o_maint_armed  (tile_armed[ID]),
          .o_mem_wait     (tile_mem_wait[ID]),
          .o_lockstep_err (tile_lockstep_err[ID]),
          .o_tmr_mismatch (tile_tmr_mismatch[ID]),
          .o_running      (tile_running[ID]),
          .o_step         (tile_step[ID])
      );
    end

    // EGRESS
    assign o_egress_valid[r] = link_out_valid[r][COLS-1][DIR_E];
    assign o_egress_data[r]  = link_out_data[r][COLS-1][DIR_E];
  end

  // READ-BACK
  // A tile drives its codeword only in the cycle of its own command read and zero otherwise,
  // so the tiles are ORed onto one register and corrected after it.
  logic [MEM_W-1:0] code_any;
  logic [MEM_W-1:0] code_r;
  logic             wgt_r;

  always_comb begin
    code_any = '0;
    for (int t = 0; t < TILE_COUNT; t++) begin
      code_any |= tile_mem_code[t];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r <= '0;
      wgt_r  <= 1'b0;
    end else begin
      code_r <= code_any;
      wgt_r  <= |tile_mem_wgt;
    end
  end

  logic [SCHED_DATA_W-1:0] sched_data;
  logic [  WGT_DATA_W-1:0] wgt_data;
  logic                    sched_single;
  logic                    sched_double;
  logic                    wgt_single;
  logic                    wgt_double;

  /* verilator lint_off PINCONNECTEMPTY */
  rp_secded_dec #(
      .DATA_W(SCHED_DATA_W)
  ) u_sched_dec (
      .i_data    (code_r[SCHED_DATA_W-1:0]),
      .i_check   (code_r[SCHED_DATA_W+:SCHED_ECC_W]),
      .o_data    (sched_data),
      .o_single  (sched_single),
      .o_double  (sched_double),
      .o_fix_mask()
  );

  rp_secded_dec #(
      .DATA_W(WGT_DATA_W)
  ) u_wgt_dec (
      .i_data    (code_r[WGT_DATA_W-1:0]),
      .i_check   (code_r[WGT_DATA_W+:WGT_ECC_W]),
      .o_data    (wgt_data),
      .o_single  (wgt_single),
      .o_double  (wgt_double),
      .o_fix_mask()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_mem_rdata = wgt_r ? MEM_W'(wgt_data) : MEM_W'(sched_data);
  assign o_mem_ce    = wgt_r ? wgt_single : sched_single;
  assign o_mem_ue    = wgt_r ? wgt_double : sched_double;

  // ALARM
  // The alarm is triplicated, because a lost alarm would let an idled step pass unflagged.
  logic alarm_mismatch;

  /* verilator lint_off PINCONNECTEMPTY */
  rp_tmr_reg #(
      .WIDTH(1)
  ) u_alarm (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (|tile_exec_ue),
      .o_q       (o_alarm),
      .o_copy    (),
      .o_mismatch(alarm_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // RESPONSES AND EVENTS
  // A command reaches o_mem_* four cycles after it is at the array input, three in the tile
  // and one here.
  typedef struct packed {
    logic done;
    logic refused;
  } resp_t;

  resp_t resp_nxt;
  resp_t resp_q;
  logic  resp_mismatch;

  assign resp_nxt.done    = |tile_mem_done;
  assign resp_nxt.refused = |tile_mem_refused;

  /* verilator lint_off PINCONNECTEMPTY */
  rp_tmr_reg #(
      .WIDTH($bits(resp_t))
  ) u_resp (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (resp_nxt),
      .o_q       (resp_q),
      .o_copy    (),
      .o_mismatch(resp_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic exec_ce_r;
  logic scrub_ce_r;
  logic scrub_ue_r;
  logic stuck_r;
  logic lockstep_err_r;
  logic tmr_mismatch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exec_ce_r      <= 1'b0;
      scrub_ce_r     <= 1'b0;
      scrub_ue_r     <= 1'b0;
      stuck_r        <= 1'b0;
      lockstep_err_r <= 1'b0;
      tmr_mismatch_r <= 1'b0;
    end else begin
      exec_ce_r      <= |tile_exec_ce;
      scrub_ce_r     <= |tile_scrub_ce;
      scrub_ue_r     <= |tile_scrub_ue;
      stuck_r        <= |tile_stuck;
      lockstep_err_r <= |tile_lockstep_err;
      tmr_mismatch_r <= (|tile_tmr_mismatch) || alarm_mismatch || resp_mismatch;
    end
  end

  // SCRUB FAULT ADDRESS
  // Every tile scrubs the same word in a slot, but a tile whose slot a command deferred finds
  // it a cycle later, so the lowest-numbered tile reporting in the cycle is named.
  typedef struct packed {
    mem_addr_t            addr;
    logic                 mem;
    logic [TILE_ID_W-1:0] tile;
  } ue_where_t;

  ue_where_t ue_where;
  ue_where_t ue_where_r;

  always_comb begin
    ue_where = '0;
    for (int t = TILE_COUNT - 1; t >= 0; t--) begin
      if (tile_scrub_ue[t]) begin
        ue_where.addr = tile_scrub_ue_addr[t];
        ue_where.mem  = tile_scrub_ue_mem[t];
        ue_where.tile = TILE_ID_W'(t);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ue_where_r <= '0;
    end else begin
      ue_where_r <= ue_where;
    end
  end

  // ARMED REWRITES AND COMMANDS IN THE SLOT
  // Each copy of the armed and wait flags is ORed over the tiles and registered on its own, so
  // the sequencer votes three independent copies. A command at the array input takes the port
  // of a slot at its sync, as in a stopped array. A command waiting in a running tile takes the
  // slot's own cycle. The tile flags the wait from its own register and the array registers it
  // again, so the flag covers the waiting command from its second cycle in the tile on. The
  // first cycle is covered by the command of the cycle before, registered here with the running
  // state of the tiles, because a command that meets a stopped slot defers it instead.
  tmr_bit_t armed_any;
  tmr_bit_t armed_r;
  tmr_bit_t wait_any;
  tmr_bit_t wait_r;
  tmr_bit_t cmd_req_r;
  tmr_bit_t running_r;

  always_comb begin
    armed_any = '0;
    wait_any  = '0;
    for (int t = 0; t < TILE_COUNT; t++) begin
      armed_any |= tile_armed[t];
      wait_any |= tile_mem_wait[t];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r   <= '0;
      wait_r    <= '0;
      cmd_req_r <= '0;
      running_r <= '0;
    end else begin
      armed_r   <= armed_any;
      wait_r    <= wait_any;
      cmd_req_r <= {i_mem_cmd[2].req, i_mem_cmd[1].req, i_mem_cmd[0].req};
      running_r <= {3{|tile_running}};
    end
  end

  for (genvar k = 0; k < 3; k++) begin : g_mem_req
    assign o_mem_req[k] = i_mem_cmd[k].req | (cmd_req_r[k] & running_r[k]) | wait_r[k];
  end

  assign o_mem_done      = resp_q.done;
  assign o_mem_refused   = resp_q.refused;
  assign o_exec_ce       = exec_ce_r;
  assign o_scrub_ce      = scrub_ce_r;
  assign o_scrub_ue      = scrub_ue_r;
  assign o_scrub_ue_addr = ue_where_r.addr;
  assign o_scrub_ue_mem  = ue_where_r.mem;
  assign o_scrub_ue_tile = ue_where_r.tile;
  assign o_stuck         = stuck_r;
  assign o_lockstep_err  = lockstep_err_r;
  assign o_maint_armed   = armed_r;
  assign o_tmr_mismatch  = tmr_mismatch_r;
  assign o_running       = |tile_running;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [TILE_COUNT-1:0] tile_mem_wait_voted;

  for (genvar t = 0; t < TILE_COUNT; t++) begin : g_sva_wait
    assign tile_mem_wait_voted[t] = (tile_mem_wait[t][0] & tile_mem_wait[t][1])
        | (tile_mem_wait[t][1] & tile_mem_wait[t][2]) | (tile_mem_wait[t][0] & tile_mem_wait[t][2]);
  end

  a_running_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tile_running == '0) || (&tile_running));

  for (genvar t = 1; t < TILE_COUNT; t++) begin : g_sva_step
    a_step_equal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_running |-> tile_step[t] == tile_step[0]);
  end

  a_one_responder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(tile_mem_done));

  a_one_read_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(tile_mem_wgt));

  a_one_waiting_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(tile_mem_wait_voted));

  a_alarm_follows_exec_ue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |tile_exec_ue |=> o_alarm);
`endif

endmodule
