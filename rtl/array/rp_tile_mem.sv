// Schedule and weight memories of one tile with their decode register and command port.
module rp_tile_mem
  import rp_pkg::*;
  import rp_sched_pkg::*;
#(
    parameter int TILE_ID = 0,
    parameter int II_MIN  = II_MIN_DEFAULT
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_rd_en,
    input  step_t                   i_rd_step,
    input  logic                    i_maint_slot,
    input  logic                    i_running,
    input  mem_cmd_t    [      2:0] i_mem_cmd,
    input  logic        [MEM_W-1:0] i_mem_wdata,
    output sched_ctrl_t             o_ctrl,
    output rq_coef_t                o_coef,
    output wgt_word_t               o_wgt,
    output logic                    o_exec_ue,
    output logic                    o_exec_ce,
    output logic                    o_mem_done,
    output logic                    o_mem_refused,
    output logic        [MEM_W-1:0] o_mem_rdata,
    output logic                    o_mem_ce,
    output logic                    o_mem_ue,
    output logic                    o_init_busy,
    output logic                    o_scrub_ce,
    output logic                    o_scrub_ue,
    output logic                    o_stuck,
    output logic                    o_tmr_mismatch
);

  // Command at the tile input to its response on the o_mem_* outputs
  localparam int MEM_RESP_LAT = 3;
  localparam int BIT_W = $clog2(MEM_W);
  localparam int SCHED = 0;
  localparam int WGT = 1;
  localparam int SCHED_CODE_W = SCHED_DATA_W + SCHED_ECC_W;
  localparam int WGT_CODE_W = WGT_DATA_W + WGT_ECC_W;

  typedef struct packed {
    logic                  busy;
    logic [MEM_ADDR_W-1:0] addr;
  } init_t;

  // What the SRAM read data belongs to in the cycle after the access
  typedef struct packed {
    logic                  exec;     // both memories read for execution
    logic                  scrub;    // one memory read by the scrub
    logic                  mem;      // memory of a scrub or command read
    logic [MEM_ADDR_W-1:0] addr;
    logic                  resp;     // command response due
    logic                  refused;
    logic                  cmd_rd;
  } stage_t;

  function automatic logic [BIT_W-1:0] one_hot_index(input logic [MEM_W-1:0] mask);
    logic [BIT_W-1:0] index;
    index = '0;
    for (int i = 0; i < MEM_W; i++) begin
      if (mask[i]) index = index | BIT_W'(i);
    end
    return index;
  endfunction

  // COMMAND INPUT REGISTERS
  mem_cmd_t [2:0] cmd_copy_r;
  logic [MEM_W-1:0] cmd_wdata_r;
  mem_cmd_t cmd;
  logic cmd_mismatch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_copy_r <= '0;
    end else begin
      cmd_copy_r <= i_mem_cmd;
    end
  end

  always_ff @(posedge i_clk) begin
    cmd_wdata_r <= i_mem_wdata;
  end

  rp_vote3 #(
      .WIDTH($bits(mem_cmd_t))
  ) u_cmd_vote (
      .i_copy    (cmd_copy_r),
      .o_q       (cmd),
      .o_mismatch(cmd_mismatch)
  );

  // ZEROING AFTER RESET
  init_t init_q;
  init_t init_nxt;
  logic  init_mismatch;

  /* verilator lint_off PINCONNECTEMPTY */
  rp_tmr_reg #(
      .WIDTH($bits(init_t)),
      .RESET_VALUE({1'b1, MEM_ADDR_W'(0)})
  ) u_init (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (init_q.busy),
      .i_d       (init_nxt),
      .o_q       (init_q),
      .o_copy    (),
      .o_mismatch(init_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign init_nxt.busy = (init_q.addr != '1);
  assign init_nxt.addr = init_q.addr + MEM_ADDR_W'(1);

  // PORT ARBITRATION
  logic cmd_hit;
  logic cmd_refuse;
  logic cmd_go;
  logic exec_go;
  logic maint_go;
  logic maint_fix;
  logic maint_mem;
  logic [MEM_ADDR_W-1:0] maint_addr;
  logic [BIT_W-1:0] maint_bit_idx;
  logic maint_bit_value;

  assign cmd_hit    = cmd.req && (cmd.tile == TILE_ID_W'(TILE_ID));
  assign cmd_refuse = cmd_hit && (init_q.busy || i_running || i_rd_en);
  assign cmd_go     = cmd_hit && !cmd_refuse;
  assign exec_go    = i_rd_en && !init_q.busy;
  assign maint_go   = i_maint_slot && !init_q.busy && !exec_go && !cmd_go;

  // SRAM PORTS
  logic [1:0] ram_en;
  logic ram_we;
  logic [MEM_ADDR_W-1:0] ram_addr;
  logic [MEM_W-1:0] ram_wdata;
  logic [MEM_W-1:0] ram_wmask;
  logic [MEM_W-1:0] sched_code;
  logic [MEM_W-1:0] wgt_code;

  always_comb begin
    ram_en    = '0;
    ram_we    = 1'b0;
    ram_addr  = maint_addr;
    ram_wdata = '0;
    ram_wmask = '0;
    if (init_q.busy) begin
      ram_en    = '1;
      ram_we    = 1'b1;
      ram_addr  = init_q.addr;
      ram_wmask = '1;
    end else if (exec_go) begin
      ram_en   = '1;
      ram_addr = i_rd_step;
    end else if (cmd_go) begin
      ram_en[cmd.mem] = 1'b1;
      ram_we          = cmd.we;
      ram_addr        = cmd.addr;
      ram_wdata       = cmd_wdata_r;
      ram_wmask       = '1;
    end else if (maint_go) begin
      ram_en[maint_mem] = 1'b1;
      ram_we            = maint_fix;
      ram_wdata         = MEM_W'(maint_bit_value) << maint_bit_idx;
      ram_wmask         = MEM_W'(1) << maint_bit_idx;
    end
  end

  rp_ram_sp #(
      .DEPTH (MEM_DEPTH),
      .ADDR_W(MEM_ADDR_W),
      .WIDTH (MEM_W)
  ) u_sched_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en[SCHED]),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .i_wmask(ram_wmask),
      .o_rdata(sched_code)
  );

  rp_ram_sp #(
      .DEPTH (MEM_DEPTH),
      .ADDR_W(MEM_ADDR_W),
      .WIDTH (MEM_W)
  ) u_wgt_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en[WGT]),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .i_wmask(ram_wmask),
      .o_rdata(wgt_code)
  );

  // SRAM STAGE TAG
  stage_t stage_q;
  stage_t stage_nxt;
  logic   stage_mismatch;

  assign stage_nxt.exec    = exec_go;
  assign stage_nxt.scrub   = maint_go && !maint_fix;
  assign stage_nxt.mem     = cmd_go ? cmd.mem : maint_mem;
  assign stage_nxt.addr    = ram_addr;
  assign stage_nxt.resp    = cmd_hit;
  assign stage_nxt.refused = cmd_refuse;
  assign stage_nxt.cmd_rd  = cmd_go && !cmd.we;

  /* verilator lint_off PINCONNECTEMPTY */
  rp_tmr_reg #(
      .WIDTH($bits(stage_t))
  ) u_stage (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (stage_nxt),
      .o_q       (stage_q),
      .o_copy    (),
      .o_mismatch(stage_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // DECODE
  logic        [SCHED_DATA_W-1:0]            sched_data;
  logic        [  WGT_DATA_W-1:0]            wgt_data;
  logic        [SCHED_CODE_W-1:0]            sched_fix_mask;
  logic        [  WGT_CODE_W-1:0]            wgt_fix_mask;
  logic        [             1:0]            single;
  logic        [             1:0]            double;
  logic        [             1:0]            fixed_value;
  logic        [             1:0][BIT_W-1:0] fixed_idx;
  sched_word_t                               sched_word;

  rp_secded_dec #(
      .DATA_W(SCHED_DATA_W)
  ) u_sched_dec (
      .i_data    (sched_code[SCHED_DATA_W-1:0]),
      .i_check   (sched_code[SCHED_DATA_W+:SCHED_ECC_W]),
      .o_data    (sched_data),
      .o_single  (single[SCHED]),
      .o_double  (double[SCHED]),
      .o_fix_mask(sched_fix_mask)
  );

  rp_secded_dec #(
      .DATA_W(WGT_DATA_W)
  ) u_wgt_dec (
      .i_data    (wgt_code[WGT_DATA_W-1:0]),
      .i_check   (wgt_code[WGT_DATA_W+:WGT_ECC_W]),
      .o_data    (wgt_data),
      .o_single  (single[WGT]),
      .o_double  (double[WGT]),
      .o_fix_mask(wgt_fix_mask)
  );

  assign sched_word         = sched_word_t'(sched_data);
  assign fixed_idx[SCHED]   = one_hot_index(MEM_W'(sched_fix_mask));
  assign fixed_idx[WGT]     = one_hot_index(MEM_W'(wgt_fix_mask));
  assign fixed_value[SCHED] = |(sched_fix_mask & ~sched_code[SCHED_CODE_W-1:0]);
  assign fixed_value[WGT]   = |(wgt_fix_mask & ~wgt_code[WGT_CODE_W-1:0]);

  // The pad bits above a weight codeword are never read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MEM_W-WGT_CODE_W-1:0] wgt_pad;
  assign wgt_pad = wgt_code[MEM_W-1:WGT_CODE_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // DECODE REGISTER
  sched_ctrl_t ctrl_nxt;
  rq_coef_t    coef_nxt;
  wgt_word_t   wgt_nxt;
  logic        exec_ue_nxt;
  logic        exec_ce_nxt;
  logic        ctrl_mismatch;
  rq_coef_t    coef_r;
  wgt_word_t   wgt_r;
  logic        exec_ue_r;
  logic        exec_ce_r;

  // An uncorrectable schedule word executes as idle. A bad weight word only matters to a MAC step.
  always_comb begin
    ctrl_nxt    = '0;
    coef_nxt    = '0;
    wgt_nxt     = '0;
    exec_ue_nxt = 1'b0;
    exec_ce_nxt = 1'b0;
    if (stage_q.exec) begin
      exec_ce_nxt = |single;
      if (double[SCHED]) begin
        exec_ue_nxt = 1'b1;
      end else begin
        ctrl_nxt    = sched_ctrl(sched_word);
        coef_nxt    = sched_coef(sched_word);
        wgt_nxt     = wgt_word_t'(wgt_data);
        exec_ue_nxt = double[WGT] && sched_word.mac_en;
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  rp_tmr_reg #(
      .WIDTH($bits(sched_ctrl_t))
  ) u_dec_ctrl (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (ctrl_nxt),
      .o_q       (o_ctrl),
      .o_copy    (),
      .o_mismatch(ctrl_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coef_r    <= '0;
      wgt_r     <= '0;
      exec_ue_r <= 1'b0;
      exec_ce_r <= 1'b0;
    end else begin
      coef_r    <= coef_nxt;
      wgt_r     <= wgt_nxt;
      exec_ue_r <= exec_ue_nxt;
      exec_ce_r <= exec_ce_nxt;
    end
  end

  assign o_coef    = coef_r;
  assign o_wgt     = wgt_r;
  assign o_exec_ue = exec_ue_r;
  assign o_exec_ce = exec_ce_r;

  // COMMAND RESPONSE
  logic             mem_done_r;
  logic             mem_refused_r;
  logic [MEM_W-1:0] mem_rdata_r;
  logic             mem_ce_r;
  logic             mem_ue_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_done_r    <= 1'b0;
      mem_refused_r <= 1'b0;
      mem_rdata_r   <= '0;
      mem_ce_r      <= 1'b0;
      mem_ue_r      <= 1'b0;
    end else begin
      mem_done_r    <= stage_q.resp && !stage_q.refused;
      mem_refused_r <= stage_q.resp && stage_q.refused;
      mem_rdata_r   <= '0;
      mem_ce_r      <= 1'b0;
      mem_ue_r      <= 1'b0;
      if (stage_q.cmd_rd) begin
        mem_rdata_r <= stage_q.mem ? MEM_W'(wgt_data) : MEM_W'(sched_data);
        mem_ce_r    <= single[stage_q.mem];
        mem_ue_r    <= double[stage_q.mem];
      end
    end
  end

  assign o_mem_done    = mem_done_r;
  assign o_mem_refused = mem_refused_r;
  assign o_mem_rdata   = mem_rdata_r;
  assign o_mem_ce      = mem_ce_r;
  assign o_mem_ue      = mem_ue_r;

  // MAINTENANCE
  logic maint_mismatch;

  rp_tile_maint #(
      .BIT_W(BIT_W)
  ) u_maint (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_grant       (maint_go),
      .o_fix         (maint_fix),
      .o_mem         (maint_mem),
      .o_addr        (maint_addr),
      .o_bit_idx     (maint_bit_idx),
      .o_bit_value   (maint_bit_value),
      .i_exec_chk    (stage_q.exec),
      .i_scrub_chk   (stage_q.scrub),
      .i_chk_mem     (stage_q.mem),
      .i_chk_addr    (stage_q.addr),
      .i_single      (single),
      .i_double      (double),
      .i_fixed_value (fixed_value),
      .i_fixed_idx   (fixed_idx),
      .i_cmd_wr      (cmd_go && cmd.we),
      .i_cmd_mem     (cmd.mem),
      .i_cmd_addr    (cmd.addr),
      .o_scrub_ce    (o_scrub_ce),
      .o_scrub_ue    (o_scrub_ue),
      .o_stuck       (o_stuck),
      .o_tmr_mismatch(maint_mismatch)
  );

  // OUTPUTS
  assign o_init_busy = init_q.busy;
  assign o_tmr_mismatch = cmd_mismatch || init_mismatch || stage_mismatch || ctrl_mismatch
      || maint_mismatch;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_tile_id :
  assert property (@(posedge i_clk) (TILE_ID >= 0) && (TILE_ID < TILES));

  a_resp_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_mem_cmd[0].req && (i_mem_cmd[0] == i_mem_cmd[1]) && (i_mem_cmd[1] == i_mem_cmd[2])
      && (i_mem_cmd[0].tile == TILE_ID_W'(TILE_ID)))
      |-> ##MEM_RESP_LAT (o_mem_done || o_mem_refused));

  a_no_read_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_q.busy |-> !i_rd_en);

  a_read_when_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> i_running);

  a_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_maint_slot |=> !i_maint_slot [* (II_MIN - 1)]);

  a_response_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_mem_done && o_mem_refused));
`endif

endmodule
