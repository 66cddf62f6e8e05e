`include "rp_backdoor_paths.svh"

`define RP_BD_TMR_WRITE(register, value) \
  begin \
    `RP_BD_CFG.register.copy0_r = value; \
    `RP_BD_CFG.register.copy1_r = value; \
    `RP_BD_CFG.register.copy2_r = value; \
  end

// The same in the copy of bank BANK of a banked setting
`define RP_BD_BANK_WRITE(register, value) \
  case (bank) \
    0: `RP_BD_TMR_WRITE(g_bank[0].register, value) \
    1: `RP_BD_TMR_WRITE(g_bank[1].register, value) \
    default: $fatal(1, "FAIL: no bank %0d of the settings", bank); \
  endcase

`define RP_BD_TILE_READ(row, col) \
  word = weight ? `RP_BD_MEM(row, col).u_wgt_ram.mem_r[addr] : `RP_BD_MEM(row, col).u_sched_ram.mem_r[addr];

// READS
function automatic logic [GAIN_CODE_W-1:0] bd_read_gain(int k);
  case (k)
    0: return `RP_BD_GAIN(0);
    1: return `RP_BD_GAIN(1);
    2: return `RP_BD_GAIN(2);
    3: return `RP_BD_GAIN(3);
    default: return 'x;
  endcase
endfunction

localparam int GOLDEN_CODE_W = 169;  // {check, data}, 160 data and 9 check bits

function automatic logic [GOLDEN_CODE_W-1:0] bd_read_golden(int k);
  case (k)
    0: return `RP_BD_GOLDEN(0);
    1: return `RP_BD_GOLDEN(1);
    2: return `RP_BD_GOLDEN(2);
    3: return `RP_BD_GOLDEN(3);
    default: return 'x;
  endcase
endfunction

// ADDR is a step of BANK, which is word BANK_DEPTH * BANK + ADDR of the memory. With the
// default bank 0, ADDR is the word address itself, 0 to MEM_DEPTH-1.
function automatic int bd_word(int bank, int addr);
  int word = BANK_DEPTH * bank + addr;
  if (bank < 0 || bank >= MEM_BANKS || addr < 0 || word >= MEM_DEPTH)
    $fatal(1, "FAIL: no tile memory word %0d of bank %0d", addr, bank);
  return word;
endfunction

function automatic logic [63:0] bd_read_mem(int tile, bit weight, int addr, int bank = 0);
  logic [63:0] word;
  addr = bd_word(bank, addr);
`define RP_BD_TILE_BODY(row, col) `RP_BD_TILE_READ(row, col)
  case (tile)
    `RP_BD_EACH_TILE
    default: word = 'x;
  endcase
`undef RP_BD_TILE_BODY
  return word;
endfunction

function automatic logic [2:0] bd_state();
  return `RP_BD_STATE;
endfunction

function automatic bit bd_soft_reset();
  return `RP_BD_SOFT_RESET;
endfunction

function automatic int bd_counter(int index);
  return index >= 0 && index < COUNTERS ? int'(`RP_BD_COUNTERS[index]) : -1;
endfunction

// WRITE SERVICE
// The test program runs in class methods, and the simulator takes neither a blocking write to
// a flop of the design nor a force from a class method. Every write to the design therefore goes
// through this one process as a request, which is carried out in the same time step before the
// caller goes on. Random choices are made by the caller, so that every draw stays in the test's
// own process.
typedef enum int {
  BD_CTRL,
  BD_DATAPATH,
  BD_LINKS,
  BD_BANK_PROGRAM,
  BD_SIGNATURE,
  BD_GAIN,
  BD_GOLDEN,
  BD_MEM,
  BD_FLOP_FLIP,
  BD_TILE_REG_FLIP,
  BD_TILE_SYNC_FLIP,
  BD_CORE_REG_FLIP,
  BD_STROBE,
  BD_BENCH  // handled by the bench's own bench_write
} bd_op_e;

typedef struct {
  bd_op_e op;
  int index;  // tile, word, flop or register
  int which;  // memory, register within the tile, copy, or bank of a setting
  int bit_sel;
  int addr;
  logic [255:0] data;
} bd_request_t;

bd_request_t bd_requests[$];
longint bd_issued = 0;
longint bd_served = 0;

task automatic bd_request(bd_request_t request);
  longint ticket;
  bd_requests.push_back(request);
  bd_issued++;
  ticket = bd_issued;
  wait (bd_served >= ticket);
endtask

// CTRL bit 0 has one copy, and bit 1 goes to the copy of BANK. II has one copy.
task automatic bd_write_ctrl(logic [7:0] value, int bank = 0);
  bd_request('{op: BD_CTRL, which: bank, data: 256'(value), default: 0});
endtask

task automatic bd_write_datapath(int ii, int egress_periods, int egress_step, int bank = 0);
  bd_request('{op: BD_DATAPATH, which: bank, index: ii, addr: egress_periods, bit_sel: egress_step, default: 0});
endtask

task automatic bd_write_links(link_cfg_t [IN_LINKS-1:0] links, int bank = 0);
  bd_request('{op: BD_LINKS, which: bank, data: 256'(links), default: 0});
endtask

task automatic bd_write_bank_program(int bank, int prologue, int kernel_id, int source_id);
  bd_request('{op: BD_BANK_PROGRAM, which: bank, index: prologue, bit_sel: kernel_id, addr: source_id, default: 0});
endtask

task automatic bd_write_signature(int bank, logic [15:0] value);
  bd_request('{op: BD_SIGNATURE, which: bank, data: 256'(value), default: 0});
endtask

task automatic bd_write_gain(int k, logic [GAIN_CODE_W-1:0] code);
  bd_request('{op: BD_GAIN, index: k, data: 256'(code), default: 0});
endtask

task automatic bd_write_golden(int k, logic [GOLDEN_CODE_W-1:0] code);
  bd_request('{op: BD_GOLDEN, index: k, data: 256'(code), default: 0});
endtask

task automatic bd_write_mem(int tile, bit weight, int addr, logic [63:0] word, int bank = 0);
  bd_request('{op: BD_MEM, index: tile, which: int'(weight), addr: bd_word(bank, addr), data: 256'(word), default: 0});
endtask

// Inverts one bit of flop INDEX of the generated list between two edges
task automatic bd_flip_flop(int index, int bit_sel);
  bd_request('{op: BD_FLOP_FLIP, index: index, bit_sel: bit_sel, default: 0});
endtask

// COMMAND STROBES
// Bits of the strobe register of the register file
localparam int STROBE_SWAP_FAULT_CLR = 0;
localparam int STROBE_SWAP_REQ = 1;
localparam int STROBE_SOFT_RESET = 2;
localparam int STROBE_SELFTEST = 3;
localparam int STROBE_SELFTEST_REFUSED_CLR = 4;
localparam int STROBE_STUCK_CLR = 5;
localparam int STROBE_REFUSED_CLR = 6;
localparam int STROBE_ALARM_CLR = 7;
localparam int STROBE_RD = 8;

// Called at a negedge, the strobe is high in that cycle, which is then S of the command, as
// for a CMD or SWAP write over I2C. The register reloads its input at the next edge.
task automatic bd_strobe(int bit_index);
  bd_request('{op: BD_STROBE, index: bit_index, default: 0});
endtask

// UPSETS OF TRIPLICATED REGISTERS
// One bit of one copy is inverted. The caller draws the copy and the bit, with the width that
// the *_width function gives for the register.
`define RP_UP_FLIP(path) \
  case (copy_sel) \
    0: path.copy0_r[bit_sel] = ~path.copy0_r[bit_sel]; \
    1: path.copy1_r[bit_sel] = ~path.copy1_r[bit_sel]; \
    default: path.copy2_r[bit_sel] = ~path.copy2_r[bit_sel]; \
  endcase

`define RP_UP_TILE_REG_PATH(which_sel, row, col) \
  case (which_sel) \
    0: `RP_UP_ACTION(`RP_BD_TILE(row, col).u_ctrl.u_step) \
    1: `RP_UP_ACTION(`RP_BD_TILE(row, col).u_ctrl.u_run) \
    2: `RP_UP_ACTION(`RP_BD_TILE(row, col).u_mem.u_dec_ctrl) \
    3: `RP_UP_ACTION(`RP_BD_TILE(row, col).u_mem.u_stage) \
    4: `RP_UP_ACTION(`RP_BD_TILE(row, col).u_mem.u_maint.u_pend) \
    5: `RP_UP_ACTION(`RP_BD_TILE(row, col).u_mem.u_exec_ue) \
    6: `RP_UP_ACTION(`RP_BD_TILE(row, col).u_mem.u_maint.u_watch) \
    7: `RP_UP_ACTION(`RP_BD_TILE(row, col).u_mem.u_maint.u_chk) \
    8: `RP_UP_ACTION(`RP_BD_TILE(row, col).u_compute.u_acc_ctrl) \
    default: `RP_UP_ACTION(`RP_BD_TILE(row, col).u_compute.u_rq_ctrl) \
  endcase

`define RP_UP_CORE_REG_PATH(which_sel) \
  case (which_sel) \
    0: `RP_UP_ACTION(`RP_BD_CORE.u_seq_swap.u_sequencer.u_state) \
    1: `RP_UP_ACTION(`RP_BD_CORE.u_seq_swap.u_sequencer.u_phase) \
    2: `RP_UP_ACTION(`RP_BD_CORE.u_seq_swap.u_sequencer.u_period) \
    3: `RP_UP_ACTION(`RP_BD_CORE.u_seq_swap.u_sequencer.u_elapsed) \
    4: `RP_UP_ACTION(`RP_BD_CORE.u_seq_swap.u_sequencer.u_run) \
    5: `RP_UP_ACTION(`RP_BD_CORE.u_seq_swap.u_sequencer.u_tokens) \
    6: `RP_UP_ACTION(`RP_BD_CORE.u_fe_port.u_strobe) \
    7: `RP_UP_ACTION(`RP_BD_CORE.u_fe_port.u_prev_tag) \
    8: `RP_UP_ACTION(`RP_BD_CORE.u_fe_port.u_inframe) \
    9: `RP_UP_ACTION(`RP_BD_CFG.u_run) \
    10: `RP_UP_ACTION(`RP_BD_CFG.u_ii) \
    11: `RP_UP_ACTION(`RP_BD_CFG.g_bank[0].u_egress_periods) \
    12: `RP_UP_ACTION(`RP_BD_CFG.g_bank[0].u_egress_step) \
    13: `RP_UP_ACTION(`RP_BD_CORE.u_seq_swap.u_sequencer.u_scrub) \
    14: `RP_UP_ACTION(`RP_BD_CORE.u_seq_swap.u_sequencer.u_slot) \
    15: `RP_UP_ACTION(`RP_BD_BANK) \
    default: `RP_UP_ACTION(`RP_BD_CORE.u_array.u_alarm) \
  endcase


// Every tile has the same registers, so tile 0 gives the widths
function automatic int tile_register_width(int which);
`define RP_UP_ACTION(path) return $bits(path.copy0_r);
  `RP_UP_TILE_REG_PATH(which, 0, 0)
`undef RP_UP_ACTION
endfunction

function automatic int core_register_width(int which);
`define RP_UP_ACTION(path) return $bits(path.copy0_r);
  `RP_UP_CORE_REG_PATH(which)
`undef RP_UP_ACTION
endfunction

task automatic bd_flip_tile_register(int tile, int which, int copy_sel, int bit_sel);
  bd_request('{op: BD_TILE_REG_FLIP, index: tile, which: which, addr: copy_sel, bit_sel: bit_sel, default: 0});
endtask

task automatic bd_flip_tile_sync(int tile, int copy_sel);
  bd_request('{op: BD_TILE_SYNC_FLIP, index: tile, addr: copy_sel, default: 0});
endtask

task automatic bd_flip_core_register(int which, int copy_sel, int bit_sel);
  bd_request('{op: BD_CORE_REG_FLIP, which: which, addr: copy_sel, bit_sel: bit_sel, default: 0});
endtask

// FLOP FORCES
// The generated flop_force and flop_release hold a case over every flop of the list, so they
// run in a process of their own without delays, which compiles to a plain function.
int flip_index;
int flip_bit;
bit flip_forced;
event flip_go;
event flip_done;

always @(flip_go) begin
  if (flip_forced) flop_force(flip_index, flip_bit);
  else flop_release(flip_index);
  ->flip_done;
end

// SERVICE PROCESS
`define RP_BD_TILE_SYNC_FLIP(row, col) \
  `RP_BD_TILE(row, col).u_ctrl.period_copy_r[copy_sel] = ~`RP_BD_TILE(row, col).u_ctrl.period_copy_r[copy_sel];

// A setting written by backdoor is no host write, so the store's own assertions on its copies
// would see a change they cannot explain. They are off until two edges later.
longint bd_quiet_until = -1;

function automatic void bd_quiet();
  $assertoff;
  bd_quiet_until = cycle + 2;
endfunction

task automatic bd_serve(bd_request_t request);
  int tile = request.index;
  int which = request.which;
  int copy_sel = request.addr;
  int bit_sel = request.bit_sel;
  int bank = request.which;
  bit weight = request.which[0];
  int addr = request.addr;
  logic [63:0] word = request.data[63:0];

  case (request.op)
    BD_CTRL, BD_DATAPATH, BD_LINKS, BD_BANK_PROGRAM, BD_SIGNATURE: bd_quiet();
    default: ;
  endcase

  case (request.op)
    BD_CTRL: begin
      `RP_BD_TMR_WRITE(u_run, request.data[CTRL_RUN])
      `RP_BD_BANK_WRITE(u_latent_signed, request.data[CTRL_LATENT_SIGNED])
    end
    BD_DATAPATH: begin
      `RP_BD_TMR_WRITE(u_ii, request.index)
      `RP_BD_BANK_WRITE(u_egress_periods, request.addr)
      `RP_BD_BANK_WRITE(u_egress_step, request.bit_sel)
    end
    BD_LINKS: `RP_BD_BANK_WRITE(u_link_cfg, request.data[$bits(link_cfg_t)*IN_LINKS-1:0])
    BD_BANK_PROGRAM: begin
      `RP_BD_BANK_WRITE(u_prologue, request.index)
      `RP_BD_BANK_WRITE(u_kernel_id, request.bit_sel)
      `RP_BD_BANK_WRITE(u_source_id, request.addr)
    end
    BD_SIGNATURE: `RP_BD_BANK_WRITE(u_signature, request.data[SIGNATURE_W-1:0])
    BD_GAIN:
      case (request.index)
        0: `RP_BD_GAIN(0) = request.data[GAIN_CODE_W-1:0];
        1: `RP_BD_GAIN(1) = request.data[GAIN_CODE_W-1:0];
        2: `RP_BD_GAIN(2) = request.data[GAIN_CODE_W-1:0];
        3: `RP_BD_GAIN(3) = request.data[GAIN_CODE_W-1:0];
        default: $fatal(1, "FAIL: no gain word %0d", request.index);
      endcase
    BD_GOLDEN:
      case (request.index)
        0: `RP_BD_GOLDEN(0) = request.data[GOLDEN_CODE_W-1:0];
        1: `RP_BD_GOLDEN(1) = request.data[GOLDEN_CODE_W-1:0];
        2: `RP_BD_GOLDEN(2) = request.data[GOLDEN_CODE_W-1:0];
        3: `RP_BD_GOLDEN(3) = request.data[GOLDEN_CODE_W-1:0];
        default: $fatal(1, "FAIL: no golden word %0d", request.index);
      endcase
    BD_MEM:
`define RP_BD_TILE_BODY(row, col) `RP_BD_TILE_WRITE(row, col)
      case (tile)
        `RP_BD_EACH_TILE
        default: $fatal(1, "FAIL: no tile %0d", tile);
      endcase
`undef RP_BD_TILE_BODY
    BD_FLOP_FLIP: begin
      flip_index = request.index;
      flip_bit = request.bit_sel;
      flip_forced = 1;
      ->flip_go;
      @(flip_done);
      #1;
      flip_forced = 0;
      ->flip_go;
      @(flip_done);
    end
    BD_TILE_REG_FLIP:
`define RP_UP_ACTION(path) `RP_UP_FLIP(path)
`define RP_BD_TILE_BODY(row, col) `RP_UP_TILE_REG_PATH(which, row, col)
      case (tile)
        `RP_BD_EACH_TILE
        default: $fatal(1, "FAIL: no tile %0d", tile);
      endcase
`undef RP_BD_TILE_BODY
    BD_TILE_SYNC_FLIP:
`define RP_BD_TILE_BODY(row, col) `RP_BD_TILE_SYNC_FLIP(row, col)
      case (tile)
        `RP_BD_EACH_TILE
        default: $fatal(1, "FAIL: no tile %0d", tile);
      endcase
`undef RP_BD_TILE_BODY
    BD_CORE_REG_FLIP: `RP_UP_CORE_REG_PATH(which)
`undef RP_UP_ACTION
    BD_STROBE: begin
      if (request.index < 0 || request.index >= $bits(`RP_BD_STROBE.copy0_r))
        $fatal(1, "FAIL: no command strobe %0d", request.index);
      `RP_BD_STROBE.copy0_r[request.index] = 1'b1;
      `RP_BD_STROBE.copy1_r[request.index] = 1'b1;
      `RP_BD_STROBE.copy2_r[request.index] = 1'b1;
    end
    default: bench_write(request);
  endcase
endtask

initial
  forever begin
    wait (bd_served < bd_issued);
    bd_serve(bd_requests.pop_front());
    bd_served++;
  end
