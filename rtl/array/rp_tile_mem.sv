// Schedule and weight memories of one tile with their decode register and command port.
module rp_tile_mem
  import rp_pkg::*;
  import rp_sched_pkg::*;
#(
    parameter int TILE_ID = 0,
    parameter int II_MIN  = II_MIN_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rd_en,  // SRAM read of a step, one cycle ahead
    input mem_addr_t i_rd_addr,  // base of the bank plus step
    input maint_t i_maint,
    input maint_t i_maint_next,  // maintenance sync of the next cycle
    input logic i_running,
    input logic i_running_next,
    input mem_cmd_t [2:0] i_mem_cmd,
    input logic [MEM_W-1:0] i_mem_wdata,  // held from a write command until it is done
    output sched_ctrl_t o_ctrl,
    output rq_coef_t o_coef,
    output wgt_word_t o_wgt,
    output logic o_exec_ue,
    output logic o_exec_ce,
    output logic o_mem_done,
    output logic o_mem_refused,
    output logic [MEM_W-1:0] o_mem_code,  // raw codeword of a command read, else zero
    output logic o_mem_wgt,  // the read codeword is a weight word
    output logic o_scrub_ce,
    output logic o_scrub_ue,
    output mem_addr_t o_scrub_ue_addr,  // with o_scrub_ue
    output logic o_scrub_ue_mem,
    output logic o_stuck,
    output tmr_bit_t o_maint_armed,
    output tmr_bit_t o_mem_wait,  // a command waits in the copy register of a running tile
    output logic o_tmr_mismatch
);

  // Command at the tile input to its response on the o_mem_* outputs
  localparam int MEM_RESP_LAT = 3;
  localparam int BIT_W = $clog2(MEM_W);
  localparam int SCHED = 0;
  localparam int WGT = 1;
  localparam int SCHED_CODE_W = SCHED_DATA_W + SCHED_ECC_W;
  localparam int WGT_CODE_W = WGT_DATA_W + WGT_ECC_W;

  // What the SRAM read data belongs to in the cycle after the access, on the macro pins
  typedef struct packed {
    logic                  exec;     // both memories read for execution
    logic                  scrub;    // one memory read by the scrub
    logic                  fix;      // bit rewrite
    logic                  mem;      // memory of a scrub or command read
    logic [MEM_ADDR_W-1:0] addr;
    logic                  resp;     // command response due
    logic                  refused;
    logic                  cmd_rd;
    logic                  defer;    // a command took the port of a stopped slot
  } stage_t;

  // What the codeword register holds, in the decode cycle
  typedef struct packed {
    logic                  exec;
    logic                  scrub;
    logic                  fix;
    logic                  mem;
    logic [MEM_ADDR_W-1:0] addr;
    logic [1:0]            written;  // by a command while the word was on the macro pins
  } word_tag_t;

  stage_t         stage_q;

  // COMMAND INPUT REGISTERS
  // A command that finds the tile running waits here for the port of the next maintenance
  // slot. The copies are rewritten with the voted command while it waits, so an upset of one
  // copy does not outlast the cycle.
  mem_cmd_t [2:0] cmd_copy_r;
  mem_cmd_t [2:0] cmd_copy_nxt;
  mem_cmd_t       cmd;
  logic           cmd_hold;
  logic           cmd_mismatch;

  assign cmd_copy_nxt = cmd_hold ? {3{cmd}} : i_mem_cmd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_copy_r <= '0;
    end else begin
      cmd_copy_r <= cmd_copy_nxt;
    end
  end

  rp_vote3 #(
      .WIDTH($bits(mem_cmd_t))
  ) u_cmd_vote (
      .i_copy    (cmd_copy_r),
      .o_q       (cmd),
      .o_mismatch(cmd_mismatch)
  );

  // COMMAND AT THE TILE INPUT
  typedef struct packed {
    logic                 req;
    logic [TILE_ID_W-1:0] tile;
  } cmd_dest_t;

  cmd_dest_t [2:0] dest_copy;
  cmd_dest_t       dest_next;
  logic            cmd_next_hit;

  for (genvar k = 0; k < 3; k++) begin : g_dest_copy
    assign dest_copy[k].req  = i_mem_cmd[k].req;
    assign dest_copy[k].tile = i_mem_cmd[k].tile;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  rp_vote3 #(
      .WIDTH($bits(cmd_dest_t))
  ) u_dest_next_vote (
      .i_copy    (dest_copy),
      .o_q       (dest_next),
      .o_mismatch()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign cmd_next_hit = dest_next.req && (dest_next.tile == TILE_ID_W'(TILE_ID));

  // MAINTENANCE SLOTS
  // A slot makes its SRAM access in the cycle its sync is at the tile input, one cycle before
  // the copy register holds it, because the step reads are one cycle ahead. A command at the
  // input in that cycle takes the port in the next one and the sequencer repeats the slot, so
  // the access is given up. In a stopped tile a command on the port in that cycle defers the
  // access by a cycle. In a running tile the cycle after the slot reads step 0, so a waiting
  // command takes the slot's own cycle and the sequencer repeats the slot.
  // The slot arms a pending correction in its own cycle.
  logic cmd_hit;
  logic zeroing;
  logic zeroing_now;
  logic slot_now;
  logic slot_early;
  logic slot_late;
  logic [MAINT_ADDR_W-1:0] slot_addr;

  assign zeroing = i_maint_next.slot && i_maint_next.zero;
  assign zeroing_now = i_maint.slot && i_maint.zero;
  assign slot_now = i_maint_next.slot && !i_maint_next.zero;
  assign slot_early = slot_now && !cmd_next_hit;
  assign slot_late = i_maint.slot && !i_maint.zero && stage_q.defer && !cmd_hit;
  assign slot_addr = slot_late ? i_maint.addr : i_maint_next.addr;

  // PORT ARBITRATION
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
  assign cmd_refuse = cmd_hit && (zeroing || zeroing_now);
  assign cmd_go     = cmd_hit && !cmd_refuse && !i_rd_en && (!i_running || slot_now);
  assign cmd_hold   = cmd_hit && !cmd_refuse && !cmd_go;
  assign exec_go    = i_rd_en && !zeroing;
  assign maint_go   = (slot_early || slot_late) && !exec_go && !cmd_go;

  // SRAM PORTS
  // Write data comes straight from the broadcast bus, which the register file holds from the
  // command until the tile is done with it, so the bus is a two-cycle path in the constraints.
  // A rewrite drives its value on every data pin and the bit mask picks the one bit.
  logic [1:0] ram_en;
  logic ram_we;
  logic [MEM_ADDR_W-1:0] ram_addr;
  logic [MEM_W-1:0] ram_wdata;
  logic [MEM_W-1:0] ram_wmask;
  logic [1:0][MEM_W-1:0] code;

  always_comb begin
    ram_en    = '0;
    ram_we    = 1'b0;
    ram_addr  = maint_addr;
    ram_wdata = '0;
    ram_wmask = '0;
    if (zeroing) begin
      ram_en    = '1;
      ram_we    = 1'b1;
      ram_addr  = i_maint_next.addr[MAINT_ADDR_W-1:1];
      ram_wmask = '1;
    end else if (exec_go) begin
      ram_en   = '1;
      ram_addr = i_rd_addr;
    end else if (cmd_go) begin
      ram_en[cmd.mem] = 1'b1;
      ram_we          = cmd.we;
      ram_addr        = cmd.addr;
      ram_wdata       = i_mem_wdata;
      ram_wmask       = '1;
    end else if (maint_go) begin
      ram_en[maint_mem] = 1'b1;
      ram_we            = maint_fix;
      ram_wdata         = {MEM_W{maint_bit_value}};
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
      .o_rdata(code[SCHED])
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
      .o_rdata(code[WGT])
  );

  // SRAM STAGE TAG
  stage_t stage_nxt;
  logic   stage_mismatch;

  assign stage_nxt.exec    = exec_go;
  assign stage_nxt.scrub   = maint_go && !maint_fix;
  assign stage_nxt.fix     = maint_go && maint_fix;
  assign stage_nxt.mem     = cmd_go ? cmd.mem : maint_mem;
  assign stage_nxt.addr    = ram_addr;
  assign stage_nxt.resp    = cmd_go || cmd_refuse;
  assign stage_nxt.refused = cmd_refuse;
  assign stage_nxt.cmd_rd  = cmd_go && !cmd.we;
  assign stage_nxt.defer   = cmd_go && slot_early && !i_running;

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

  // CODEWORD REGISTER
  // The macro's clock-to-output takes half the period at the slow corner, so the read data
  // goes straight into a register and is decoded in the next cycle. A flip of one of these
  // flops is a single error that the decoder corrects.
  logic      [1:0][MEM_W-1:0] code_r;
  word_tag_t                  word_nxt;
  word_tag_t                  word_q;
  logic                       word_mismatch;
  logic                       cmd_wr_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r <= '0;
    end else begin
      code_r <= code;
    end
  end

  assign cmd_wr_hit       = cmd_go && cmd.we && (cmd.addr == stage_q.addr);

  assign word_nxt.exec    = stage_q.exec;
  assign word_nxt.scrub   = stage_q.scrub;
  assign word_nxt.fix     = stage_q.fix;
  assign word_nxt.mem     = stage_q.mem;
  assign word_nxt.addr    = stage_q.addr;
  assign word_nxt.written = {cmd_wr_hit && cmd.mem, cmd_wr_hit && !cmd.mem};

  /* verilator lint_off PINCONNECTEMPTY */
  rp_tmr_reg #(
      .WIDTH($bits(word_tag_t))
  ) u_word (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (word_nxt),
      .o_q       (word_q),
      .o_copy    (),
      .o_mismatch(word_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // DECODE
  logic        [SCHED_DATA_W-1:0]            sched_data;
  logic        [  WGT_DATA_W-1:0]            wgt_data;
  logic        [SCHED_CODE_W-1:0]            sched_fix_mask;
  logic        [  WGT_CODE_W-1:0]            wgt_fix_mask;
  logic        [             1:0]            single;
  logic        [             1:0]            double;
  logic        [             1:0][MEM_W-1:0] fix_mask;
  sched_word_t                               sched_word;
  wgt_data_t                                 wgt_word;

  rp_secded_dec #(
      .DATA_W(SCHED_DATA_W)
  ) u_sched_dec (
      .i_data    (code_r[SCHED][SCHED_DATA_W-1:0]),
      .i_check   (code_r[SCHED][SCHED_DATA_W+:SCHED_ECC_W]),
      .o_data    (sched_data),
      .o_single  (single[SCHED]),
      .o_double  (double[SCHED]),
      .o_fix_mask(sched_fix_mask)
  );

  rp_secded_dec #(
      .DATA_W(WGT_DATA_W)
  ) u_wgt_dec (
      .i_data    (code_r[WGT][WGT_DATA_W-1:0]),
      .i_check   (code_r[WGT][WGT_DATA_W+:WGT_ECC_W]),
      .o_data    (wgt_data),
      .o_single  (single[WGT]),
      .o_double  (double[WGT]),
      .o_fix_mask(wgt_fix_mask)
  );

  assign sched_word      = sched_word_t'(sched_data);
  assign wgt_word        = wgt_data_t'(wgt_data);
  assign fix_mask[SCHED] = MEM_W'(sched_fix_mask);
  assign fix_mask[WGT]   = MEM_W'(wgt_fix_mask);

  // DECODE REGISTER
  sched_ctrl_t ctrl_nxt;
  rq_coef_t    coef_nxt;
  wgt_word_t   wgt_nxt;
  logic        exec_ue_nxt;
  logic        exec_ce_nxt;
  logic        ctrl_mismatch;
  rq_coef_t    coef_r;
  wgt_word_t   wgt_r;
  logic        exec_ue;
  logic        exec_ue_mismatch;
  logic        exec_ce_r;

  // An uncorrectable error in either word idles the whole step, whatever it would have done.
  always_comb begin
    ctrl_nxt    = '0;
    coef_nxt    = '0;
    wgt_nxt     = '0;
    exec_ue_nxt = 1'b0;
    exec_ce_nxt = 1'b0;
    if (word_q.exec) begin
      exec_ce_nxt = |single;
      exec_ue_nxt = |double;
      if (!(|double)) begin
        ctrl_nxt = sched_ctrl(sched_word, wgt_word.ctrl);
        coef_nxt = sched_coef(sched_word);
        wgt_nxt  = wgt_word.weight;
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

  // The uncorrectable flag is triplicated, because a lost flag would leave an idled step
  // without its alarm.
  /* verilator lint_off PINCONNECTEMPTY */
  rp_tmr_reg #(
      .WIDTH(1)
  ) u_exec_ue (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_en      (1'b1),
      .i_d       (exec_ue_nxt),
      .o_q       (exec_ue),
      .o_copy    (),
      .o_mismatch(exec_ue_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coef_r    <= '0;
      wgt_r     <= '0;
      exec_ce_r <= 1'b0;
    end else begin
      coef_r    <= coef_nxt;
      wgt_r     <= wgt_nxt;
      exec_ce_r <= exec_ce_nxt;
    end
  end

  assign o_coef    = coef_r;
  assign o_wgt     = wgt_r;
  assign o_exec_ue = exec_ue;
  assign o_exec_ce = exec_ce_r;

  // COMMAND RESPONSE
  // The response is registered here, one cycle after the SRAM read, because the macro's
  // clock-to-output leaves too little of the period for the gating and the array's OR. The
  // raw codeword goes to the array, which corrects it after its own read-back register.
  typedef struct packed {
    logic done;
    logic refused;
  } resp_t;

  logic              rd_sched;
  logic              rd_wgt;
  logic  [MEM_W-1:0] resp_code_r;
  logic              resp_wgt_r;
  resp_t             resp_nxt;
  resp_t             resp_q;
  logic              resp_mismatch;

  assign rd_sched = stage_q.cmd_rd && (stage_q.mem == 1'(SCHED));
  assign rd_wgt   = stage_q.cmd_rd && (stage_q.mem == 1'(WGT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_code_r <= '0;
      resp_wgt_r  <= 1'b0;
    end else begin
      resp_code_r <= (code[SCHED] & {MEM_W{rd_sched}}) | (code[WGT] & {MEM_W{rd_wgt}});
      resp_wgt_r  <= rd_wgt;
    end
  end

  // A single done or refused flop would give a lost or false answer on one upset.
  assign resp_nxt.done    = stage_q.resp && !stage_q.refused;
  assign resp_nxt.refused = stage_q.resp && stage_q.refused;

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

  assign o_mem_code    = resp_code_r;
  assign o_mem_wgt     = resp_wgt_r;
  assign o_mem_done    = resp_q.done;
  assign o_mem_refused = resp_q.refused;

  // MAINTENANCE
  logic maint_mismatch;

  rp_tile_maint #(
      .BIT_W(BIT_W)
  ) u_maint (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_slot         (i_maint.slot && !i_maint.zero),
      .i_arm          (i_maint.arm),
      .i_scrub_addr   (slot_addr),
      .i_grant        (maint_go),
      .o_fix          (maint_fix),
      .o_mem          (maint_mem),
      .o_addr         (maint_addr),
      .o_bit_idx      (maint_bit_idx),
      .o_bit_value    (maint_bit_value),
      .o_armed        (o_maint_armed),
      .i_exec_chk     (word_q.exec),
      .i_scrub_chk    (word_q.scrub),
      .i_fix_busy     (stage_q.fix || word_q.fix),
      .i_fix_chk      (word_q.fix),
      .i_chk_mem      (word_q.mem),
      .i_chk_addr     (word_q.addr),
      .i_chk_written  (word_q.written),
      .i_single       (single),
      .i_double       (double),
      .i_fix_mask     (fix_mask),
      .i_code         (code_r),
      .i_cmd_wr       (cmd_go && cmd.we),
      .i_cmd_mem      (cmd.mem),
      .i_cmd_addr     (cmd.addr),
      .o_scrub_ce     (o_scrub_ce),
      .o_scrub_ue     (o_scrub_ue),
      .o_scrub_ue_addr(o_scrub_ue_addr),
      .o_scrub_ue_mem (o_scrub_ue_mem),
      .o_stuck        (o_stuck),
      .o_tmr_mismatch (maint_mismatch)
  );

  // WAIT FOR THE RUNNING SLOT
  // Each copy says whether its copy register holds a command for this tile while the tile
  // runs. The flag leaves a register, because the command and sync inputs that form it arrive
  // too late in the cycle to cross the array. The array registers it again for the sequencer,
  // which then holds the scrub pointer over the slot the command takes.
  tmr_bit_t wait_nxt;
  tmr_bit_t wait_r;

  for (genvar k = 0; k < 3; k++) begin : g_wait
    assign wait_nxt[k] = cmd_copy_nxt[k].req && (cmd_copy_nxt[k].tile == TILE_ID_W'(TILE_ID))
        && i_running_next;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      wait_r <= wait_nxt;
    end
  end

  assign o_mem_wait = wait_r;

  // OUTPUTS
  assign o_tmr_mismatch = cmd_mismatch || stage_mismatch || word_mismatch || ctrl_mismatch
      || exec_ue_mismatch || resp_mismatch || maint_mismatch;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic cmd_in_hit;

  assign cmd_in_hit = i_mem_cmd[0].req && (i_mem_cmd[0] == i_mem_cmd[1])
      && (i_mem_cmd[1] == i_mem_cmd[2]) && (i_mem_cmd[0].tile == TILE_ID_W'(TILE_ID));

  a_tile_id :
  assert property (@(posedge i_clk) (TILE_ID >= 0) && (TILE_ID < TILES));

  a_resp_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cmd_go || cmd_refuse) |-> ##(MEM_RESP_LAT - 1) (o_mem_done || o_mem_refused));

  a_resp_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_in_hit |-> ##[MEM_RESP_LAT:MEM_RESP_LAT+II_MAX] (o_mem_done || o_mem_refused));

  a_wdata_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cmd_hit && cmd.we) |-> $stable(
      i_mem_wdata
  ));

  a_running_cmd_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cmd_go && i_running) |-> slot_now);

  a_cmd_never_over_exec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_go |-> !exec_go);

  a_no_cmd_while_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_hold |-> !dest_next.req);

  a_no_read_in_zeroing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) zeroing |-> !i_rd_en);

  a_read_when_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> i_running_next);

  a_maint_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> i_maint == $past(i_maint_next));

  a_running_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (slot_early && i_running_next) |-> !exec_go);

  a_slot_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_late |-> $past(
      slot_early && cmd_go
  ));

  a_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_maint.slot && !i_maint.zero) |=> !i_maint.slot [* (II_MIN - 1)]);

  a_response_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_mem_done && o_mem_refused));

  a_quiet_read_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !stage_q.cmd_rd |=> (o_mem_code == '0) && !o_mem_wgt);
`endif

endmodule
