// Host register decode with indirect access to the tile memories and the gain table.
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
    output reg_data_t                    o_bus_rdata,       // cycle after i_bus_rd
    output logic                         o_ready,
    input  seq_state_e                   i_state,
    input  logic                         i_init_done,
    input  logic                         i_mem_allow,
    output logic                         o_reg_wr,
    output reg_addr_t                    o_reg_addr,
    output reg_data_t                    o_reg_wdata,
    input  reg_data_t                    i_cfg_rdata,
    input  logic                         i_cfg_rhit,
    input  reg_data_t                    i_mon_rdata,
    input  logic                         i_mon_rhit,
    input  logic                         i_alarm,
    input  logic                         i_refused_sticky,
    input  logic                         i_stuck_sticky,
    output logic                         o_alarm_clr,
    output logic                         o_refused_clr,
    output logic                         o_stuck_clr,
    output mem_cmd_t   [            2:0] o_mem_cmd,
    output logic       [      MEM_W-1:0] o_mem_wdata,
    input  logic                         i_mem_done,
    input  logic                         i_mem_refused,
    input  logic       [      MEM_W-1:0] i_mem_rdata,
    input  logic                         i_mem_ce,
    input  logic                         i_mem_ue,
    output logic                         o_gain_we,
    output logic       [            1:0] o_gain_idx,
    output logic       [GAIN_WORD_W-1:0] o_gain_wdata,
    output logic                         o_tmr_mismatch
);

  localparam int TIMER_W = $clog2(MEM_TIMEOUT + 1);
  localparam int GAIN_IDX_W = 2;
  localparam int MEM_STATUS_W = 5;

  typedef logic [MEM_TARGET_W-1:0] target_t;
  typedef logic [MEM_ADDR_FIELD_W-1:0] mem_addr_t;

  // ACCESS GATE
  logic host_wr;
  logic host_rd;

  assign o_ready = i_init_done && (i_state != SEQ_INIT);
  assign host_wr = i_bus_wr & o_ready;
  assign host_rd = i_bus_rd & o_ready;

  assign o_reg_wr = host_wr;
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
  logic [MEM_DATA_BYTES-1:0][REG_DATA_W-1:0] staging;
  logic [MEM_DATA_BYTES-1:0] staging_mismatch;
  logic load_rdata;
  logic [MEM_DATA_BYTES-1:0][REG_DATA_W-1:0] rdata_bytes;

  assign rdata_bytes = (MEM_DATA_W)'(i_mem_rdata);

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
  logic                         cmd_wr;
  logic                         cmd_write;
  logic                         cmd_read;
  logic [MEM_TARGET_KIND_W-1:0] kind;
  logic                         kind_tile;
  logic                         kind_gain;
  logic                         busy_r;
  logic                         cmd_ok;
  logic                         tile_start;
  logic                         gain_start;

  assign cmd_wr = host_wr && (i_bus_addr == ADDR_MEM_CMD);
  assign cmd_write = cmd_wr & i_bus_wdata[MEM_CMD_WRITE];
  assign cmd_read = cmd_wr & i_bus_wdata[MEM_CMD_READ];
  assign kind = target[MEM_TARGET_KIND_LSB+:MEM_TARGET_KIND_W];
  assign kind_tile = (kind == MEM_KIND_SCHED) || (kind == MEM_KIND_WGT);
  assign kind_gain = (kind == MEM_KIND_GAIN);

  // The gain table has no read port here, so a gain read is refused.
  always_comb begin
    cmd_ok = 1'b0;
    if (!busy_r && i_mem_allow && (cmd_write ^ cmd_read)) begin
      if (kind_tile) cmd_ok = 1'b1;
      if (kind_gain && cmd_write && (32'(mem_addr) < FE_WORDS)) cmd_ok = 1'b1;
    end
  end

  assign tile_start = cmd_ok & kind_tile;
  assign gain_start = cmd_ok & kind_gain;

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

  // verilator lint_on PINCONNECTEMPTY

  // RESPONSE
  logic [TIMER_W-1:0] timer_r;
  logic               read_pending_r;
  logic               done_r;
  logic               refused_r;
  logic               ce_r;
  logic               ue_r;
  logic [  MEM_W-1:0] wdata_r;
  logic               gain_we_r;
  logic               timed_out;

  assign timed_out  = busy_r && (timer_r == TIMER_W'(MEM_TIMEOUT));
  assign load_rdata = busy_r & read_pending_r & i_mem_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r         <= 1'b0;
      timer_r        <= '0;
      read_pending_r <= 1'b0;
      done_r         <= 1'b0;
      refused_r      <= 1'b0;
      ce_r           <= 1'b0;
      ue_r           <= 1'b0;
      wdata_r        <= '0;
      gain_we_r      <= 1'b0;
    end else begin
      gain_we_r <= gain_start;
      if (cmd_wr) begin
        done_r    <= gain_start;
        refused_r <= ~cmd_ok;
        ce_r      <= 1'b0;
        ue_r      <= 1'b0;
      end
      if (tile_start) begin
        busy_r         <= 1'b1;
        timer_r        <= '0;
        read_pending_r <= cmd_read;
        wdata_r        <= (kind == MEM_KIND_WGT) ? wgt_code : sched_code;
      end else if (busy_r) begin
        timer_r <= timer_r + 1'b1;
        if (i_mem_done || i_mem_refused || timed_out) begin
          busy_r    <= 1'b0;
          done_r    <= i_mem_done;
          refused_r <= ~i_mem_done;
          ce_r      <= i_mem_done & i_mem_ce;
          ue_r      <= i_mem_done & i_mem_ue;
        end
      end
    end
  end

  assign o_mem_wdata  = wdata_r;
  assign o_gain_we    = gain_we_r;
  assign o_gain_idx   = mem_addr[GAIN_IDX_W-1:0];
  assign o_gain_wdata = staging_flat[GAIN_WORD_W-1:0];

  // READ MUX
  logic      [          MEM_STATUS_W-1:0] mem_status;
  reg_data_t                              status;
  reg_data_t                              rdata;
  reg_data_t                              rdata_r;
  logic                                   in_staging;
  logic      [$clog2(MEM_DATA_BYTES)-1:0] staging_idx;

  always_comb begin
    mem_status                               = '0;
    mem_status[MEM_STATUS_BUSY]              = busy_r;
    mem_status[MEM_STATUS_DONE]              = done_r;
    mem_status[MEM_STATUS_REFUSED]           = refused_r;
    mem_status[MEM_STATUS_CE]                = ce_r;
    mem_status[MEM_STATUS_UE]                = ue_r;

    status                                   = '0;
    status[STATUS_STATE_LSB+:STATUS_STATE_W] = i_state;
    status[STATUS_INIT_DONE]                 = i_init_done;
    status[STATUS_ALARM]                     = i_alarm;
    status[STATUS_REFUSED]                   = i_refused_sticky;
    status[STATUS_STUCK]                     = i_stuck_sticky;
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
        if (in_staging) rdata = staging[staging_idx];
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

  assign o_bus_rdata    = rdata_r;
  assign o_tmr_mismatch = target_mismatch | addr_mismatch | (|staging_mismatch) | cmd_mismatch;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_access_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ready |-> !o_reg_wr);

  a_req_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd.req |=> !cmd.req);

  a_start_only_in_config :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tile_start | gain_start) |-> i_mem_allow);

  a_no_start_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> !tile_start);
`endif

endmodule
