// Host register decode with indirect access to the tile memories, the gain table and the golden frame.
module rp_regfile
  import rp_pkg::*;
  import rp_sched_pkg::*;
  import rp_reg_pkg::*;
#(
    parameter reg_data_t VARIANT     = 8'd0,
    parameter int        MEM_TIMEOUT = 127    // cycles to wait for a tile answer
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_bus_wr,
    input  logic                         i_bus_rd,
    input  reg_addr_t                    i_bus_addr,
    input  reg_data_t                    i_bus_wdata,
    output reg_data_t                    o_bus_rdata,                // BUS_RD_LAT after i_bus_rd
    output logic                         o_ready,                    // registered
    input  seq_state_e                   i_state,
    input  logic                         i_init_done,
    input  logic                         i_mem_allow,
    input  logic                         i_shadow_allow,             // RUN and no swap busy
    input  logic                         i_active_bank,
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
    input  reg_data_t                    i_swap_rdata,
    input  logic                         i_swap_rhit,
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
    output logic                         o_swap_req,
    output logic                         o_swap_fault_clr,
    output logic       [            1:0] o_mem_bank_wr,
    output logic                         o_mem_busy,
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
  typedef logic [MEM_TARGET_KIND_W-1:0] kind_t;

  // Memory command and status
  typedef struct packed {
    logic                   busy;
    logic [TIMER_W-1:0]     timer;
    logic                   read_pending;
    kind_t                  kind;
    logic [TABLE_IDX_W-1:0] table_idx;
    logic                   gain_we;
    logic                   gain_rd;
    logic                   golden_we;
    logic                   golden_rd;
    logic                   done;
    logic                   refused;
    logic                   ce;
    logic                   ue;
  } mem_ctl_t;

  // verilator lint_off PINCONNECTEMPTY
  // Only the voted value of the triplicated registers is used, except for the command copies.

  // REQUEST STAGE
  // The request of the I2C target and o_ready are registered before anything here decodes
  // them, so no input reaches an output through logic. The owners see the request one cycle
  // after the I2C target's strobe, straight from these registers, and they answer one cycle
  // later from their own read registers.
  typedef struct packed {
    logic ready;
    logic wr;
    logic rd;
  } req_t;

  typedef struct packed {
    reg_addr_t addr;
    reg_data_t wdata;
  } req_data_t;

  req_t      req;
  req_t      req_nxt;
  req_data_t req_data;
  req_data_t req_data_nxt;
  logic      req_mismatch;
  logic      req_data_mismatch;

  assign req_nxt = '{
          ready: i_init_done && (i_state != SEQ_INIT),
          wr: i_bus_wr & req.ready,
          rd: i_bus_rd & req.ready
      };

  rp_tmr_reg #(
      .WIDTH      ($bits(req_t)),
      .RESET_VALUE('0)
  ) u_req (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (req_nxt),
      .o_q       (req),
      .o_copy    (),
      .o_mismatch(req_mismatch)
  );

  // The address and data are held until the next request, so the owners' answers and the
  // variant's address decode in the core refer to the same request.
  assign req_data_nxt = '{addr: i_bus_addr, wdata: i_bus_wdata};

  rp_tmr_reg #(
      .WIDTH      ($bits(req_data_t)),
      .RESET_VALUE('0)
  ) u_req_data (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (i_bus_wr | i_bus_rd),
      .i_d       (req_data_nxt),
      .o_q       (req_data),
      .o_copy    (),
      .o_mismatch(req_data_mismatch)
  );

  logic      host_wr;
  logic      host_rd;
  reg_addr_t host_addr;
  reg_data_t host_wdata;

  assign host_wr     = req.wr;
  assign host_rd     = req.rd;
  assign host_addr   = req_data.addr;
  assign host_wdata  = req_data.wdata;

  assign o_ready     = req.ready;
  assign o_reg_wr    = host_wr;
  assign o_reg_rd    = host_rd;
  assign o_reg_addr  = host_addr;
  assign o_reg_wdata = host_wdata;

  // STROBE STAGE
  // The strobes decoded from the request are registered as well. The status clears, the
  // command and swap pulses and the read of the owners' answers come one cycle after o_reg_wr
  // and o_reg_rd. A soft reset written together with a self-test command takes the self-test
  // command away.
  typedef struct packed {
    logic rd;                    // the owners' answers are on their ports
    logic alarm_clr;
    logic refused_clr;
    logic stuck_clr;
    logic selftest_refused_clr;
    logic selftest_cmd;
    logic soft_reset;
    logic swap_req;
    logic swap_fault_clr;
  } strobe_t;

  logic    sel_status_clr;
  logic    sel_cmd;
  logic    sel_swap;
  strobe_t strobe;
  strobe_t strobe_nxt;
  logic    strobe_mismatch;

  assign sel_status_clr = host_wr && (host_addr == ADDR_STATUS_CLR);
  assign sel_cmd = host_wr && (host_addr == ADDR_CMD);
  assign sel_swap = host_wr && (host_addr == ADDR_SWAP);
  assign strobe_nxt = '{
          rd: host_rd,
          alarm_clr: sel_status_clr & host_wdata[STATUS_ALARM],
          refused_clr: sel_status_clr & host_wdata[STATUS_REFUSED],
          stuck_clr: sel_status_clr & host_wdata[STATUS_STUCK],
          selftest_refused_clr: sel_status_clr & host_wdata[STATUS_SELFTEST_REFUSED],
          selftest_cmd: sel_cmd & host_wdata[CMD_SELFTEST] & ~host_wdata[CMD_SOFT_RESET],
          soft_reset: sel_cmd & host_wdata[CMD_SOFT_RESET],
          swap_req: sel_swap & host_wdata[SWAP_REQUEST],
          swap_fault_clr: sel_swap & host_wdata[SWAP_FAULT_CLR]
      };

  rp_tmr_reg #(
      .WIDTH      ($bits(strobe_t)),
      .RESET_VALUE('0)
  ) u_strobe (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (strobe_nxt),
      .o_q       (strobe),
      .o_copy    (),
      .o_mismatch(strobe_mismatch)
  );

  assign o_alarm_clr            = strobe.alarm_clr;
  assign o_refused_clr          = strobe.refused_clr;
  assign o_stuck_clr            = strobe.stuck_clr;
  assign o_selftest_refused_clr = strobe.selftest_refused_clr;
  assign o_soft_reset           = strobe.soft_reset;
  assign o_selftest_cmd         = strobe.selftest_cmd;
  assign o_swap_req             = strobe.swap_req;
  assign o_swap_fault_clr       = strobe.swap_fault_clr;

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
      .i_en      (host_wr && (host_addr == ADDR_MEM_TARGET)),
      .i_d       (host_wdata[MEM_TARGET_W-1:0]),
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
      .i_en      (host_wr && (host_addr == ADDR_MEM_ADDR)),
      .i_d       (host_wdata[MEM_ADDR_FIELD_W-1:0]),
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

    assign byte_we = host_wr && (host_addr == ADDR_MEM_DATA_FIRST + REG_ADDR_W'(b));

    rp_tmr_reg #(
        .WIDTH      (REG_DATA_W),
        .RESET_VALUE('0)
    ) u_byte (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_en      (byte_we | load_rdata),
        .i_d       (load_rdata ? rdata_bytes[b] : host_wdata),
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
  logic  shadow_ok;
  logic  cmd_ok;
  logic  tile_start;
  logic  table_start;

  assign cmd_wr = host_wr && (host_addr == ADDR_MEM_CMD);
  assign cmd_write = cmd_wr & host_wdata[MEM_CMD_WRITE];
  assign cmd_read = cmd_wr & host_wdata[MEM_CMD_READ];
  assign kind = target[MEM_TARGET_KIND_LSB+:MEM_TARGET_KIND_W];
  assign kind_tile = (kind == MEM_KIND_SCHED) || (kind == MEM_KIND_WGT);
  assign table_addr_ok = (32'(mem_addr) < FE_WORDS);
  // In RUN only the shadow bank of a tile memory is reached, through the reserved step.
  assign shadow_ok = i_shadow_allow && kind_tile && (mem_addr[MEM_ADDR_W-1] != i_active_bank);
  assign cmd_ok = !ctl.busy && (i_mem_allow || shadow_ok) && (cmd_write ^ cmd_read)
      && (kind_tile || table_addr_ok);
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

  // Bank of every tile write sent, for the clean state of the bank
  for (genvar b = 0; b < MEM_BANKS; b++) begin : g_bank_wr
    assign o_mem_bank_wr[b] = cmd.req && cmd.we && (cmd.addr[MEM_ADDR_W-1] == 1'(b));
  end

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
  assign o_mem_busy = ctl.busy;
  assign load_rdata = ctl.busy & ctl.read_pending & resp_done;

  always_comb begin
    ctl_nxt           = ctl;
    ctl_nxt.gain_we   = 1'b0;
    ctl_nxt.gain_rd   = 1'b0;
    ctl_nxt.golden_we = 1'b0;
    ctl_nxt.golden_rd = 1'b0;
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
        ctl_nxt.gain_we   = (kind == MEM_KIND_GAIN);
        ctl_nxt.golden_we = (kind == MEM_KIND_GOLDEN);
      end else begin
        ctl_nxt.busy         = 1'b1;
        ctl_nxt.timer        = '0;
        ctl_nxt.read_pending = cmd_read;
        ctl_nxt.gain_rd      = table_start & (kind == MEM_KIND_GAIN);
        ctl_nxt.golden_rd    = table_start & (kind == MEM_KIND_GOLDEN);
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
  assign o_gain_we      = ctl.gain_we;
  assign o_gain_rd      = ctl.gain_rd;
  assign o_gain_idx     = ctl.table_idx;
  assign o_gain_wdata   = staging_flat[GAIN_WORD_W-1:0];
  assign o_golden_we    = ctl.golden_we;
  assign o_golden_rd    = ctl.golden_rd;
  assign o_golden_idx   = ctl.table_idx;
  assign o_golden_wdata = staging_flat[FE_W-1:0];

  // READ
  // The register file answers for its own registers with the latency of an owner: the
  // request stage selects the byte into a read register, in the cycle in which the owners
  // select theirs, and in the next cycle the byte of the owner that hit is taken into the
  // read register that the I2C target loads.
  logic      [          MEM_STATUS_W-1:0] mem_status;
  reg_data_t                              status;
  reg_data_t                              own_rdata;
  logic                                   own_hit;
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

  assign in_staging  = (host_addr >= ADDR_MEM_DATA_FIRST) && (host_addr <= ADDR_MEM_DATA_LAST);
  assign staging_idx = $bits(staging_idx)'(host_addr - ADDR_MEM_DATA_FIRST);

  always_comb begin
    own_rdata = '0;
    own_hit   = 1'b1;
    unique case (host_addr)
      ADDR_ID: own_rdata = ID_VALUE;
      ADDR_VARIANT: own_rdata = VARIANT;
      ADDR_STATUS: own_rdata = status;
      ADDR_MEM_TARGET: own_rdata = REG_DATA_W'(target);
      ADDR_MEM_ADDR: own_rdata = REG_DATA_W'(mem_addr);
      ADDR_MEM_STATUS: own_rdata = REG_DATA_W'(mem_status);
      ADDR_SWAP: own_rdata = '0;
      default: begin
        own_hit = 1'b0;
        if (in_staging) own_rdata = staging[staging_idx];
      end
    endcase
  end

  // Read data and hits are single flops: an upset changes at most one answer.
  reg_data_t own_rdata_r;
  logic      own_hit_r;
  logic      staging_hit_r;
  reg_data_t rdata;
  reg_data_t rdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_rdata_r   <= '0;
      own_hit_r     <= 1'b0;
      staging_hit_r <= 1'b0;
    end else if (host_rd) begin
      own_rdata_r   <= own_rdata;
      own_hit_r     <= own_hit;
      staging_hit_r <= in_staging;
    end
  end

  always_comb begin
    rdata = '0;
    if (own_hit_r) begin
      rdata = own_rdata_r;
    end else begin
      if (i_cfg_rhit) rdata = i_cfg_rdata;
      if (i_mon_rhit) rdata = i_mon_rdata;
      if (i_selftest_rhit) rdata = i_selftest_rdata;
      if (i_swap_rhit) rdata = i_swap_rdata;
      if (staging_hit_r) rdata = own_rdata_r;
      if (i_var_rhit) rdata = i_var_rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
    end else if (strobe.rd) begin
      rdata_r <= rdata;
    end
  end

  assign o_bus_rdata = rdata_r;
  assign o_tmr_mismatch = req_mismatch | req_data_mismatch | strobe_mismatch | target_mismatch |
      addr_mismatch | (|staging_mismatch) | cmd_mismatch | ctl_mismatch;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_access_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ready |-> !o_reg_wr && !o_reg_rd);

  // The I2C target takes the answer BUS_RD_LAT cycles after its strobe: one cycle to o_reg_rd,
  // one in the owner's read register and one in rdata_r.
  a_read_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_rd |=> strobe.rd);

  a_req_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd.req |=> !cmd.req);

  a_start_only_in_config :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) table_start |-> i_mem_allow);

  a_running_start_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tile_start && !i_mem_allow) |-> i_shadow_allow && (mem_addr[MEM_ADDR_W-1] != i_active_bank));

  a_timeout_covers_run :
  assert property (@(posedge i_clk) MEM_TIMEOUT > II_MAX + 12);

  a_no_start_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctl.busy |-> !(tile_start | table_start));

  a_table_strobes_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_gain_we | o_gain_rd | o_golden_we | o_golden_rd) |=> !(o_gain_we | o_gain_rd | o_golden_we | o_golden_rd));

  a_pulses_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_soft_reset |=> !o_soft_reset);

  a_swap_pulses_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_swap_req | o_swap_fault_clr) |=> !(o_swap_req | o_swap_fault_clr));

  a_bank_write_one_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_mem_bank_wr));
`endif

endmodule
