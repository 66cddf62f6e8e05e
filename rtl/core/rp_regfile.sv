// Host register decode with indirect access to the tile memories, the gain table and the golden frame.
module rp_regfile
  import rp_pkg::*;
  import rp_sched_pkg::*;
  import rp_reg_pkg::*;
#(
    parameter reg_data_t VARIANT     = 8'd0,
    parameter int        MEM_TIMEOUT = 31     // cycles to wait for a tile answer
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_bus_wr,
    input  logic                         i_bus_rd,
    input  reg_addr_t                    i_bus_addr,
    input  reg_data_t                    i_bus_wdata,
    output reg_data_t                    o_bus_rdata,                // cycle after i_bus_rd
    output logic                         o_ready,
    input  seq_state_e                   i_state,
    input  logic                         i_init_done,
    input  logic                         i_mem_allow,
    output logic                         o_reg_wr,
    output logic                         o_reg_rd,
    output reg_addr_t                    o_reg_addr,
    output reg_data_t                    o_reg_wdata,
    input  reg_data_t                    i_cfg_rdata,
    input  logic                         i_cfg_rhit,
    input  reg_data_t                    i_mon_rdata,
    input  logic                         i_mon_rhit,
    input  reg_data_t                    i_selftest_rdata,
    input  logic                         i_selftest_rhit,
    input  reg_data_t                    i_var_rdata,
    input  logic                         i_var_rhit,
    input  logic                         i_alarm,
    input  logic                         i_refused_sticky,
    input  logic                         i_stuck_sticky,
    input  logic                         i_selftest_refused_sticky,
    output logic                         o_alarm_clr,
    output logic                         o_refused_clr,
    output logic                         o_stuck_clr,
    output logic                         o_selftest_refused_clr,
    output logic                         o_soft_reset,
    output logic                         o_selftest_cmd,
    output mem_cmd_t   [            2:0] o_mem_cmd,
    output logic       [      MEM_W-1:0] o_mem_wdata,
    input  logic                         i_mem_done,
    input  logic                         i_mem_refused,
    input  logic       [      MEM_W-1:0] i_mem_rdata,
    input  logic                         i_mem_ce,
    input  logic                         i_mem_ue,
    output logic                         o_gain_we,
    output logic                         o_gain_rd,
    output logic       [            1:0] o_gain_idx,
    output logic       [GAIN_WORD_W-1:0] o_gain_wdata,
    input  logic                         i_gain_rdone,
    input  logic       [GAIN_WORD_W-1:0] i_gain_rdata,
    input  logic                         i_gain_ce,
    input  logic                         i_gain_ue,
    output logic                         o_golden_we,
    output logic                         o_golden_rd,
    output logic       [            1:0] o_golden_idx,
    output logic       [       FE_W-1:0] o_golden_wdata,
    input  logic                         i_golden_rdone,
    input  logic       [       FE_W-1:0] i_golden_rdata,
    input  logic                         i_golden_ce,
    input  logic                         i_golden_ue,
    output logic                         o_tmr_mismatch
);

  localparam int TIMER_W = $clog2(MEM_TIMEOUT + 1);
  localparam int TABLE_IDX_W = 2;
  localparam int MEM_STATUS_W = 5;

  typedef logic [MEM_TARGET_W-1:0] target_t;
  typedef logic [MEM_ADDR_FIELD_W-1:0] mem_addr_t;
  typedef logic [MEM_TARGET_KIND_W-1:0] kind_t;

  // Memory command and status
  typedef struct packed {
    logic                   busy;
    logic [TIMER_W-1:0]     timer;
    logic                   read_pending;
    kind_t                  kind;
    logic [TABLE_IDX_W-1:0] table_idx;
    logic                   table_we;
    logic                   table_rd;
    logic                   done;
    logic                   refused;
    logic                   ce;
    logic                   ue;
  } mem_ctl_t;

  // ACCESS GATE
  logic host_wr;
  logic host_rd;

  assign o_ready = i_init_done && (i_state != SEQ_INIT);
  assign host_wr = i_bus_wr & o_ready;
  assign host_rd = i_bus_rd & o_ready;

  assign o_reg_wr = host_wr;
  assign o_reg_rd = host_rd;
  assign o_reg_addr = i_bus_addr;
  assign o_reg_wdata = i_bus_wdata;

  // STATUS CLEAR
  logic sel_status_clr;

  assign sel_status_clr = host_wr && (i_bus_addr == ADDR_STATUS_CLR);
  assign o_alarm_clr    = sel_status_clr & i_bus_wdata[STATUS_ALARM];
  assign o_refused_clr  = sel_status_clr & i_bus_wdata[STATUS_REFUSED];
  assign o_stuck_clr    = sel_status_clr & i_bus_wdata[STATUS_STUCK];

  // verilator lint_off PINCONNECTEMPTY
  // Only the voted value of the triplicated registers is used, except for the command copies.

  // COMMAND PULSES
  // A soft reset written together with a self-test command takes the self-test command away.
  logic       sel_cmd;
  logic [1:0] pulse_nxt;
  logic [1:0] pulse;
  logic       pulse_mismatch;

  assign sel_cmd = host_wr && (i_bus_addr == ADDR_CMD);
  assign pulse_nxt = {
    sel_cmd & i_bus_wdata[CMD_SELFTEST] & ~i_bus_wdata[CMD_SOFT_RESET],
    sel_cmd & i_bus_wdata[CMD_SOFT_RESET]
  };

  rp_tmr_reg #(
      .WIDTH      (2),
      .RESET_VALUE('0)
  ) u_pulse (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (pulse_nxt),
      .o_q       (pulse),
      .o_copy    (),
      .o_mismatch(pulse_mismatch)
  );

  assign o_soft_reset = pulse[0];
  assign o_selftest_cmd = pulse[1];
  assign o_selftest_refused_clr = sel_status_clr & i_bus_wdata[STATUS_SELFTEST_REFUSED];

  // TARGET AND ADDRESS
  target_t   target;
  mem_addr_t mem_addr;
  logic      target_mismatch;
  logic      addr_mismatch;

  rp_tmr_reg #(
      .WIDTH      (MEM_TARGET_W),
      .RESET_VALUE('0)
  ) u_target (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (host_wr && (i_bus_addr == ADDR_MEM_TARGET)),
      .i_d       (i_bus_wdata[MEM_TARGET_W-1:0]),
      .o_q       (target),
      .o_copy    (),
      .o_mismatch(target_mismatch)
  );

  rp_tmr_reg #(
      .WIDTH      (MEM_ADDR_FIELD_W),
      .RESET_VALUE('0)
  ) u_mem_addr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (host_wr && (i_bus_addr == ADDR_MEM_ADDR)),
      .i_d       (i_bus_wdata[MEM_ADDR_FIELD_W-1:0]),
      .o_q       (mem_addr),
      .o_copy    (),
      .o_mismatch(addr_mismatch)
  );

  // STAGING BYTES
  // The staging bytes stay triplicated up to the encoder because a byte loaded over a slow
  // I2C transfer would otherwise carry an upset into a valid codeword.
  mem_ctl_t                                      ctl;
  logic                                          load_rdata;
  logic     [    MEM_DATA_W-1:0]                 read_word;
  logic     [MEM_DATA_BYTES-1:0][REG_DATA_W-1:0] staging;
  logic     [MEM_DATA_BYTES-1:0]                 staging_mismatch;
  logic     [MEM_DATA_BYTES-1:0][REG_DATA_W-1:0] rdata_bytes;

  always_comb begin
    unique case (ctl.kind)
      MEM_KIND_GAIN: read_word = MEM_DATA_W'(i_gain_rdata);
      MEM_KIND_GOLDEN: read_word = MEM_DATA_W'(i_golden_rdata);
      default: read_word = MEM_DATA_W'(i_mem_rdata);
    endcase
  end

  assign rdata_bytes = read_word;

  for (genvar b = 0; b < MEM_DATA_BYTES; b++) begin : g_staging
    logic byte_we;

    assign byte_we = host_wr && (i_bus_addr == ADDR_MEM_DATA_FIRST + REG_ADDR_W'(b));

    rp_tmr_reg #(
        .WIDTH      (REG_DATA_W),
        .RESET_VALUE('0)
    ) u_byte (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_en      (byte_we | load_rdata),
        .i_d       (load_rdata ? rdata_bytes[b] : i_bus_wdata),
        .o_q       (staging[b]),
        .o_copy    (),
        .o_mismatch(staging_mismatch[b])
    );
  end

  // ENCODERS
  logic [MEM_DATA_W-1:0] staging_flat;
  logic [SCHED_ECC_W-1:0] sched_check;
  logic [WGT_ECC_W-1:0] wgt_check;
  logic [MEM_W-1:0] sched_code;
  logic [MEM_W-1:0] wgt_code;

  assign staging_flat = staging;

  rp_secded_enc #(
      .DATA_W(SCHED_DATA_W)
  ) u_sched_enc (
      .i_data (staging_flat[SCHED_DATA_W-1:0]),
      .o_check(sched_check)
  );

  rp_secded_enc #(
      .DATA_W(WGT_DATA_W)
  ) u_wgt_enc (
      .i_data (staging_flat[WGT_DATA_W-1:0]),
      .o_check(wgt_check)
  );

  assign sched_code = {sched_check, staging_flat[SCHED_DATA_W-1:0]};
  assign wgt_code   = MEM_W'({wgt_check, staging_flat[WGT_DATA_W-1:0]});

  // COMMAND DECODE
  logic  cmd_wr;
  logic  cmd_write;
  logic  cmd_read;
  kind_t kind;
  logic  kind_tile;
  logic  table_addr_ok;
  logic  cmd_ok;
  logic  tile_start;
  logic  table_start;

  assign cmd_wr = host_wr && (i_bus_addr == ADDR_MEM_CMD);
  assign cmd_write = cmd_wr & i_bus_wdata[MEM_CMD_WRITE];
  assign cmd_read = cmd_wr & i_bus_wdata[MEM_CMD_READ];
  assign kind = target[MEM_TARGET_KIND_LSB+:MEM_TARGET_KIND_W];
  assign kind_tile = (kind == MEM_KIND_SCHED) || (kind == MEM_KIND_WGT);
  assign table_addr_ok = (32'(mem_addr) < FE_WORDS);
  assign cmd_ok = !ctl.busy && i_mem_allow && (cmd_write ^ cmd_read) && (kind_tile || table_addr_ok);
  assign tile_start = cmd_ok & kind_tile;
  assign table_start = cmd_ok & ~kind_tile;

  // TILE COMMAND
  mem_cmd_t cmd;
  mem_cmd_t cmd_d;
  logic     cmd_en;
  logic     cmd_mismatch;

  always_comb begin
    cmd_d     = cmd;
    cmd_d.req = 1'b0;
    cmd_en    = cmd.req;
    if (tile_start) begin
      cmd_en     = 1'b1;
      cmd_d.req  = 1'b1;
      cmd_d.we   = cmd_write;
      cmd_d.mem  = (kind == MEM_KIND_WGT);
      cmd_d.tile = target[MEM_TARGET_TILE_LSB+:MEM_TARGET_TILE_W];
      cmd_d.addr = mem_addr;
    end
  end

  rp_tmr_reg #(
      .WIDTH      ($bits(mem_cmd_t)),
      .RESET_VALUE('0)
  ) u_cmd (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (cmd_en),
      .i_d       (cmd_d),
      .o_q       (cmd),
      .o_copy    (o_mem_cmd),
      .o_mismatch(cmd_mismatch)
  );

  // RESPONSE
  // A table write completes in the command cycle; a table read answers three cycles later.
  mem_ctl_t ctl_nxt;
  logic     ctl_mismatch;
  logic     resp_done;
  logic     resp_refused;
  logic     resp_ce;
  logic     resp_ue;
  logic     timed_out;

  always_comb begin
    unique case (ctl.kind)
      MEM_KIND_GAIN: begin
        resp_done = i_gain_rdone;
        resp_ce   = i_gain_ce;
        resp_ue   = i_gain_ue;
      end
      MEM_KIND_GOLDEN: begin
        resp_done = i_golden_rdone;
        resp_ce   = i_golden_ce;
        resp_ue   = i_golden_ue;
      end
      default: begin
        resp_done = i_mem_done;
        resp_ce   = i_mem_ce;
        resp_ue   = i_mem_ue;
      end
    endcase
  end

  assign resp_refused = i_mem_refused & ((ctl.kind == MEM_KIND_SCHED) | (ctl.kind == MEM_KIND_WGT));
  assign timed_out = ctl.busy && (ctl.timer == TIMER_W'(MEM_TIMEOUT));
  assign load_rdata = ctl.busy & ctl.read_pending & resp_done;

  always_comb begin
    ctl_nxt          = ctl;
    ctl_nxt.table_we = 1'b0;
    ctl_nxt.table_rd = 1'b0;
    if (cmd_wr) begin
      ctl_nxt.done    = table_start & cmd_write;
      ctl_nxt.refused = ~cmd_ok;
      ctl_nxt.ce      = 1'b0;
      ctl_nxt.ue      = 1'b0;
    end
    if (cmd_ok) begin
      ctl_nxt.kind      = kind;
      ctl_nxt.table_idx = mem_addr[TABLE_IDX_W-1:0];
      if (table_start && cmd_write) begin
        ctl_nxt.table_we = 1'b1;
      end else begin
        ctl_nxt.busy         = 1'b1;
        ctl_nxt.timer        = '0;
        ctl_nxt.read_pending = cmd_read;
        ctl_nxt.table_rd     = table_start;
      end
    end else if (ctl.busy) begin
      ctl_nxt.timer = ctl.timer + 1'b1;
      if (resp_done || resp_refused || timed_out) begin
        ctl_nxt.busy    = 1'b0;
        ctl_nxt.done    = resp_done;
        ctl_nxt.refused = ~resp_done;
        ctl_nxt.ce      = resp_done & resp_ce;
        ctl_nxt.ue      = resp_done & resp_ue;
      end
    end
  end

  rp_tmr_reg #(
      .WIDTH      ($bits(mem_ctl_t)),
      .RESET_VALUE('0)
  ) u_ctl (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (ctl_nxt),
      .o_q       (ctl),
      .o_copy    (),
      .o_mismatch(ctl_mismatch)
  );

  // verilator lint_on PINCONNECTEMPTY

  // The codeword is data with its own check bits, so it is not triplicated.
  logic [MEM_W-1:0] wdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wdata_r <= '0;
    end else if (tile_start) begin
      wdata_r <= (kind == MEM_KIND_WGT) ? wgt_code : sched_code;
    end
  end

  assign o_mem_wdata    = wdata_r;
  assign o_gain_we      = ctl.table_we & (ctl.kind == MEM_KIND_GAIN);
  assign o_gain_rd      = ctl.table_rd & (ctl.kind == MEM_KIND_GAIN);
  assign o_gain_idx     = ctl.table_idx;
  assign o_gain_wdata   = staging_flat[GAIN_WORD_W-1:0];
  assign o_golden_we    = ctl.table_we & (ctl.kind == MEM_KIND_GOLDEN);
  assign o_golden_rd    = ctl.table_rd & (ctl.kind == MEM_KIND_GOLDEN);
  assign o_golden_idx   = ctl.table_idx;
  assign o_golden_wdata = staging_flat[FE_W-1:0];

  // READ MUX
  logic      [          MEM_STATUS_W-1:0] mem_status;
  reg_data_t                              status;
  reg_data_t                              rdata;
  reg_data_t                              rdata_r;
  logic                                   in_staging;
  logic      [$clog2(MEM_DATA_BYTES)-1:0] staging_idx;

  always_comb begin
    mem_status                               = '0;
    mem_status[MEM_STATUS_BUSY]              = ctl.busy;
    mem_status[MEM_STATUS_DONE]              = ctl.done;
    mem_status[MEM_STATUS_REFUSED]           = ctl.refused;
    mem_status[MEM_STATUS_CE]                = ctl.ce;
    mem_status[MEM_STATUS_UE]                = ctl.ue;

    status                                   = '0;
    status[STATUS_STATE_LSB+:STATUS_STATE_W] = i_state;
    status[STATUS_INIT_DONE]                 = i_init_done;
    status[STATUS_ALARM]                     = i_alarm;
    status[STATUS_REFUSED]                   = i_refused_sticky;
    status[STATUS_STUCK]                     = i_stuck_sticky;
    status[STATUS_SELFTEST_REFUSED]          = i_selftest_refused_sticky;
  end

  assign in_staging  = (i_bus_addr >= ADDR_MEM_DATA_FIRST) && (i_bus_addr <= ADDR_MEM_DATA_LAST);
  assign staging_idx = $bits(staging_idx)'(i_bus_addr - ADDR_MEM_DATA_FIRST);

  always_comb begin
    rdata = '0;
    unique case (i_bus_addr)
      ADDR_ID: rdata = ID_VALUE;
      ADDR_VARIANT: rdata = VARIANT;
      ADDR_STATUS: rdata = status;
      ADDR_MEM_TARGET: rdata = REG_DATA_W'(target);
      ADDR_MEM_ADDR: rdata = REG_DATA_W'(mem_addr);
      ADDR_MEM_STATUS: rdata = REG_DATA_W'(mem_status);
      default: begin
        if (i_cfg_rhit) rdata = i_cfg_rdata;
        if (i_mon_rhit) rdata = i_mon_rdata;
        if (i_selftest_rhit) rdata = i_selftest_rdata;
        if (in_staging) rdata = staging[staging_idx];
        if (i_var_rhit) rdata = i_var_rdata;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
    end else if (host_rd) begin
      rdata_r <= rdata;
    end
  end

  assign o_bus_rdata = rdata_r;
  assign o_tmr_mismatch = target_mismatch | addr_mismatch | (|staging_mismatch) | cmd_mismatch |
      pulse_mismatch | ctl_mismatch;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_access_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ready |-> !o_reg_wr);

  a_req_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd.req |=> !cmd.req);

  a_start_only_in_config :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tile_start | table_start) |-> i_mem_allow);

  a_no_start_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctl.busy |-> !(tile_start | table_start));

  a_table_strobes_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_gain_we | o_gain_rd | o_golden_we | o_golden_rd) |=> !(o_gain_we | o_gain_rd | o_golden_we | o_golden_rd));

  a_pulses_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_soft_reset |=> !o_soft_reset);
`endif

endmodule
