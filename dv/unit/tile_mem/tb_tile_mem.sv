// Unit testbench of the tile control and tile memory, with its own tile model and decoder.
module tb_tile_mem;

  // The model updates its state in place at the clock edge, and helpers take int arguments.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  import rp_pkg::*;
  import rp_sched_pkg::*;

  localparam int TILE = 6;
  localparam int RESP_LAT = 3;
  localparam int STOPPED_SLOT = 32;
  localparam int PASS_SLOTS = 4 * MEM_DEPTH;  // one scrub pass over both memories, at most
  localparam int INIT_CYCLES = MEM_DEPTH;
  localparam int SEED = 32'h5eed_0042;

  typedef struct {
    logic [56:0] data;
    bit          single;
    bit          double_err;
  } dec_t;

  typedef struct packed {
    sched_ctrl_t ctrl;
    rq_coef_t    coef;
    wgt_word_t   wgt;
    logic        ue;
    logic        ce;
  } exec_t;

  // DUT
  logic                    clk;
  logic                    rst_n;
  tmr_bit_t                sync_start;
  tmr_bit_t                sync_stop;
  tmr_bit_t                sync_period;
  ii_t                     ii;
  mem_cmd_t    [      2:0] mem_cmd;
  logic        [MEM_W-1:0] mem_wdata;
  maint_t      [      2:0] sync_maint;
  mem_addr_t   [      2:0] sync_base;
  logic                    rd_en;
  mem_addr_t               rd_addr;
  maint_t                  maint;
  maint_t                  maint_next;
  logic                    running_next;
  logic                    maint_slot;
  tmr_bit_t                maint_armed;
  logic                    running;
  step_t                   step;
  logic                    lockstep_err;
  logic                    ctrl_mismatch;
  sched_ctrl_t             ctrl;
  rq_coef_t                coef;
  wgt_word_t               wgt;
  logic                    exec_ue;
  logic                    exec_ce;
  logic                    mem_done;
  logic                    mem_refused;
  logic        [MEM_W-1:0] mem_code;
  logic                    mem_wgt;
  logic                    scrub_ce;
  logic                    scrub_ue;
  mem_addr_t               scrub_ue_addr;
  logic                    scrub_ue_mem;
  tmr_bit_t                mem_wait;
  logic                    stuck;
  logic                    mem_mismatch;

  rp_tile_ctrl u_ctrl (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_sync_start  (sync_start),
      .i_sync_stop   (sync_stop),
      .i_sync_period (sync_period),
      .i_sync_maint  (sync_maint),
      .i_sync_base   (sync_base),
      .i_ii          (ii),
      .o_rd_en       (rd_en),
      .o_rd_addr     (rd_addr),
      .o_maint       (maint),
      .o_maint_next  (maint_next),
      .o_running     (running),
      .o_running_next(running_next),
      .o_step        (step),
      .o_lockstep_err(lockstep_err),
      .o_tmr_mismatch(ctrl_mismatch)
  );

  rp_tile_mem #(
      .TILE_ID(TILE)
  ) u_mem (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_rd_en       (rd_en),
      .i_rd_addr     (rd_addr),
      .i_maint       (maint),
      .i_maint_next  (maint_next),
      .i_running     (running),
      .i_running_next(running_next),
      .i_mem_cmd     (mem_cmd),
      .i_mem_wdata   (mem_wdata),
      .o_ctrl        (ctrl),
      .o_coef        (coef),
      .o_wgt         (wgt),
      .o_exec_ue     (exec_ue),
      .o_exec_ce     (exec_ce),
      .o_mem_done    (mem_done),
      .o_mem_refused (mem_refused),
      .o_mem_code    (mem_code),
      .o_mem_wgt     (mem_wgt),
      .o_scrub_ce    (scrub_ce),
      .o_scrub_ue    (scrub_ue),
      .o_scrub_ue_addr(scrub_ue_addr),
      .o_scrub_ue_mem(scrub_ue_mem),
      .o_stuck       (stuck),
      .o_maint_armed (maint_armed),
      .o_mem_wait    (mem_wait),
      .o_tmr_mismatch(mem_mismatch)
  );

  assign maint_slot = maint.slot && !maint.zero;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // REFERENCE CODE
  // Data bit i sits at the i-th integer from 3 up that is not a power of two.
  function automatic int data_pos(input int index);
    int pos;
    int count;
    pos   = 2;
    count = -1;
    while (count < index) begin
      pos++;
      if ((pos & (pos - 1)) != 0) count++;
    end
    return pos;
  endfunction

  function automatic logic [63:0] encode(input logic [56:0] data, input int width);
    logic [6:0] check;
    check = '0;
    for (int i = 0; i < width; i++) begin
      for (int j = 0; j < 6; j++) begin
        if (((data_pos(i) >> j) & 1) == 1) check[j] ^= data[i];
      end
    end
    data = data & ((57'(1) << width) - 57'(1));
    check[6] = ^{check[5:0], data};
    return (64'(check) << width) | 64'(data);
  endfunction

  function automatic dec_t decode(input logic [63:0] code, input int width);
    dec_t       d;
    logic [6:0] check;
    int         syndrome;
    bit         parity;
    bit         named;
    d.data   = '0;
    check    = 7'(code >> width);
    syndrome = 0;
    parity   = ^check;
    for (int i = 0; i < width; i++) begin
      d.data[i] = code[i];
      parity ^= code[i];
      if (code[i]) syndrome ^= data_pos(i);
    end
    syndrome ^= int'(check[5:0]);
    d.single     = 0;
    d.double_err = 0;
    if (parity) begin
      named = (syndrome == 0) || ((syndrome & (syndrome - 1)) == 0);
      for (int i = 0; i < width; i++) begin
        if (data_pos(i) == syndrome) begin
          d.data[i] = ~d.data[i];
          named     = 1;
        end
      end
      if (named) d.single = 1;
      else d.double_err = 1;
    end else if (syndrome != 0) begin
      d.double_err = 1;
    end
    return d;
  endfunction

  // Fields placed by the schedule and weight word tables of the interface specification
  function automatic exec_t expect_exec(input logic [63:0] sched_code, input logic [63:0] wgt_code);
    exec_t e;
    dec_t  ds;
    dec_t  dw;
    ds   = decode(sched_code, SCHED_DATA_W);
    dw   = decode(wgt_code, WGT_DATA_W);
    e    = '0;
    e.ce = ds.single || dw.single;
    e.ue = ds.double_err || dw.double_err;
    if (!e.ue) begin
      e.ctrl.route_n    = ds.data[56:54];
      e.ctrl.route_e    = ds.data[53:51];
      e.ctrl.route_s    = ds.data[50:48];
      e.ctrl.route_w    = ds.data[47:45];
      e.ctrl.route_c    = ds.data[44:42];
      e.ctrl.ob_sel     = ds.data[41:40];
      e.ctrl.mac_en     = ds.data[39];
      e.ctrl.mac_group  = ds.data[38];
      e.ctrl.mac_clear  = ds.data[37];
      e.ctrl.mac_mode   = ds.data[36:35];
      e.ctrl.mac_sel    = ds.data[34:31];
      e.ctrl.partner_op = ds.data[30:29];
      e.ctrl.rq_en      = ds.data[28];
      e.ctrl.rq_src     = ds.data[27:24];
      e.ctrl.rq_dst     = ds.data[23:21];
      e.coef.mult       = ds.data[20:9];
      e.coef.shift      = ds.data[8:4];
      e.coef.relu       = ds.data[3];
      e.ctrl.cap_send   = dw.data[48];
      e.ctrl.cap_group  = dw.data[49];
      e.ctrl.cap_high   = dw.data[50];
      e.ctrl.cap_dst    = dw.data[52:51];
      e.wgt             = dw.data[47:0];
    end
    return e;
  endfunction

  // MEMORY IMAGE
  logic [56:0] gold_sched[MEM_DEPTH];
  logic [52:0] gold_wgt  [MEM_DEPTH];
  int          errors;
  int          cyc;

  function automatic logic [63:0] code_of(input bit mem, input int addr);
    return mem ? encode(57'(gold_wgt[addr]), WGT_DATA_W) : encode(gold_sched[addr], SCHED_DATA_W);
  endfunction

  function automatic logic [63:0] ram_word(input bit mem, input int addr);
    return mem ? u_mem.u_wgt_ram.mem_r[addr] : u_mem.u_sched_ram.mem_r[addr];
  endfunction

  task automatic ram_put(input bit mem, input int addr, input logic [63:0] code);
    if (mem) u_mem.u_wgt_ram.mem_r[addr] = code;
    else u_mem.u_sched_ram.mem_r[addr] = code;
  endtask

  task automatic fail(input string msg);
    errors++;
    $display("FAIL: cycle %0d: %s", cyc, msg);
  endtask

  function automatic logic [56:0] random_data(input bit mem);
    logic [63:0] r;
    r = {$urandom(), $urandom()};
    return mem ? 57'(r[52:0]) : r[56:0];
  endfunction

  task automatic load_word(input bit mem, input int addr, input logic [56:0] data);
    if (mem) gold_wgt[addr] = data[52:0];
    else gold_sched[addr] = data;
    ram_put(mem, addr, code_of(mem, addr));
  endtask

  task automatic flip(input bit mem, input int addr, input int bit_idx);
    logic [63:0] w;
    w = ram_word(mem, addr);
    w[bit_idx] = ~w[bit_idx];
    ram_put(mem, addr, w);
  endtask

  function automatic int code_width(input bit mem);
    return mem ? WGT_DATA_W + WGT_ECC_W : SCHED_DATA_W + SCHED_ECC_W;
  endfunction

  function automatic int clean_words();
    int n;
    n = 0;
    for (int a = 0; a < MEM_DEPTH; a++) begin
      if (ram_word(0, a) == code_of(0, a)) n++;
      if (ram_word(1, a) == code_of(1, a)) n++;
    end
    return n;
  endfunction

  // TILE MODEL AND MONITOR
  // The model follows the tile rules from the syncs the testbench drove, one cycle later.
  tmr_bit_t prev_start;
  tmr_bit_t prev_stop;
  tmr_bit_t prev_period;
  bit       model_ok;
  logic      rd_en_ahead;
  mem_addr_t rd_addr_ahead;
  mem_addr_t [2:0] base_wire_q;  // base copies on the wires one cycle back
  mem_addr_t [2:0] base_reg_q;  // and two cycles back, as the tile's copy registers hold them
  bit       run_m;
  int       count_m;
  exec_t    exec_pipe   [2];
  int       slot_ref;
  bit       slot_exact;
  int       last_slot;
  int       n_scrub_ce;
  int       n_scrub_ue;
  int       n_stuck;
  int       n_lockstep;
  int       n_exec_ue;
  int       n_exec_ce;
  int       n_slots;
  int       n_mismatch;
  int       n_ue_idle;
  int       n_reads     [MEM_BANKS];

  function automatic bit vote(input tmr_bit_t c);
    return (c[0] & c[1]) | (c[1] & c[2]) | (c[0] & c[2]);
  endfunction

  function automatic int vote_addr(input mem_addr_t [2:0] c);
    mem_addr_t v;
    v = (c[0] & c[1]) | (c[1] & c[2]) | (c[0] & c[2]);
    return int'(v);
  endfunction

  always @(posedge clk) begin
    bit    s_start;
    bit    s_stop;
    bit    s_period;
    bit    exp_rd;
    int    exp_step;
    int    exp_addr;
    bit    exp_slot;
    bit    exp_err;
    bit    exp_running;
    bit    was_running;
    int    step_m;
    exec_t issued;
    exec_t got;

    was_running = run_m;
    step_m      = count_m;
    s_start     = vote(prev_start);
    s_stop      = vote(prev_stop);
    s_period    = vote(prev_period);
    exp_rd      = 0;
    exp_step    = 0;
    exp_slot    = 0;
    exp_err     = 0;
    exp_running = run_m || s_start;

    if (run_m) begin
      if (s_start || s_stop || s_period) begin
        exp_err = (count_m != 0);
        count_m = 1;
        if (s_stop) begin
          run_m      = 0;
          slot_ref   = cyc;
          slot_exact = 0;
        end else begin
          exp_rd = 1;
        end
      end else begin
        exp_err = (count_m == 0);
        if (count_m == int'(ii) - 1) begin
          exp_slot = 1;
          count_m  = 0;
        end else begin
          exp_rd   = 1;
          exp_step = count_m;
          count_m++;
        end
      end
    end else if (s_start && !s_stop) begin
      run_m   = 1;
      exp_rd  = 1;
      count_m = 1;
    end

    // Step 0 takes the base that arrived with its sync, a later step the copy registers
    exp_addr = (vote_addr(exp_step == 0 ? base_wire_q : base_reg_q) + exp_step) % MEM_DEPTH;
    issued = '0;
    if (exp_rd) begin
      issued = expect_exec(ram_word(0, exp_addr), ram_word(1, exp_addr));
      if (!decode(
              ram_word(0, exp_addr), SCHED_DATA_W
          ).double_err && decode(
              ram_word(0, exp_addr), SCHED_DATA_W
          ).data != gold_sched[exp_addr])
        fail($sformatf("schedule word %0d no longer holds its data", exp_addr));
      if (!decode(
              ram_word(1, exp_addr), WGT_DATA_W
          ).double_err && 53'(decode(
              ram_word(1, exp_addr), WGT_DATA_W
          ).data) != gold_wgt[exp_addr])
        fail($sformatf("weight word %0d no longer holds its data", exp_addr));
      n_reads[exp_addr / BANK_DEPTH]++;
    end

    if (maint.zero) begin
      slot_ref   = cyc;
      slot_exact = 0;
    end

    if (model_ok && rst_n) begin
      if (was_running && int'(step) != step_m)
        fail($sformatf("step counter %0d, expected %0d", step, step_m));
      if (rd_en_ahead !== exp_rd || (exp_rd && int'(rd_addr_ahead) != exp_addr))
        fail($sformatf(
             "read issue %0b word %0d, expected %0b word %0d", rd_en_ahead, rd_addr_ahead, exp_rd,
             exp_addr));
      if (lockstep_err !== exp_err)
        fail($sformatf("lockstep error %0b, expected %0b", lockstep_err, exp_err));
      if (running !== exp_running)
        fail($sformatf("running %0b, expected %0b", running, exp_running));
      if (exp_running && maint_slot !== exp_slot)
        fail($sformatf("maintenance slot %0b while running, expected %0b", maint_slot, exp_slot));
      if (!exp_running && maint_slot) begin
        if (slot_exact && cyc - slot_ref != STOPPED_SLOT)
          fail($sformatf("stopped slot gap %0d, expected %0d", cyc - slot_ref, STOPPED_SLOT));
        if (!slot_exact && cyc - slot_ref > STOPPED_SLOT)
          fail($sformatf("first stopped slot after %0d cycles", cyc - slot_ref));
      end
      if (!exp_running && !maint_slot && cyc - slot_ref >= STOPPED_SLOT)
        fail("stopped slot missing");

      got = {ctrl, coef, wgt, exec_ue, exec_ce};
      if (got !== exec_pipe[0])
        fail($sformatf("decode register %h, expected %h", got, exec_pipe[0]));
    end

    if (maint_slot) last_slot = cyc;
    if (maint_slot && !exp_running) begin
      slot_ref   = cyc;
      slot_exact = 1;
    end
    if (model_ok && rst_n) begin
      n_scrub_ce += int'(scrub_ce);
      n_scrub_ue += int'(scrub_ue);
      n_stuck += int'(stuck);
      n_lockstep += int'(lockstep_err);
      n_exec_ue += int'(exec_ue);
      n_exec_ce += int'(exec_ce);
      n_slots += int'(maint_slot);
      n_mismatch += int'(ctrl_mismatch || mem_mismatch);
      if (!mem_done && (mem_code != '0 || mem_wgt)) fail("read-back bus driven without a read");
      if (exec_ue) begin
        if (ctrl == '0 && coef == '0 && wgt == '0) n_ue_idle++;
        else fail("uncorrectable step not idle");
      end
    end

    exec_pipe[0] = exec_pipe[1];
    exec_pipe[1] = issued;

    if (!rst_n) begin
      model_ok     = 1;
      run_m        = 0;
      count_m      = 0;
      exec_pipe[0] = '0;
      exec_pipe[1] = '0;
      slot_ref     = cyc;
      slot_exact   = 0;
    end

    prev_start    = sync_start;
    prev_stop     = sync_stop;
    prev_period   = sync_period;
    rd_en_ahead   = rd_en;
    rd_addr_ahead = rd_addr;
    base_reg_q    = base_wire_q;
    base_wire_q   = sync_base;
    cyc++;
  end

  // MAINTENANCE SYNC
  // The testbench stands in for the sequencer: zeroing after reset, the slot of the reserved
  // step while running, one slot every 32 cycles while stopped but never in a start cycle, and
  // the shared scrub pointer. The pointer holds after a slot in which the tile was armed or a
  // command reached the tile. Syncs are driven just after the falling edge, once the stimulus
  // tasks have set theirs.
  bit     drv_run;
  int     drv_period;
  int     drv_zero;
  int     drv_stopped;
  int     drv_ptr;
  maint_t drv_maint;

  always @(negedge clk) begin
    #1;
    drv_maint = '0;
    if (!rst_n) begin
      drv_run     = 0;
      drv_zero    = 0;
      drv_stopped = 0;
      drv_ptr     = 0;
    end else if (drv_zero < MEM_DEPTH) begin
      drv_maint.slot = 1'b1;
      drv_maint.zero = 1'b1;
      drv_maint.addr = MAINT_ADDR_W'(2 * drv_zero);
      drv_zero++;
    end else begin
      if (vote(sync_start) || vote(sync_period)) drv_period = cyc;
      if (vote(sync_start) && !vote(sync_stop)) drv_run = 1;
      if (vote(sync_stop)) drv_run = 0;
      if (drv_run) begin
        drv_stopped = 0;
        if (cyc == drv_period + int'(ii) - 1) begin
          drv_maint.slot = 1'b1;
          drv_period += int'(ii);
        end
      end else begin
        drv_stopped++;
        if (drv_stopped == STOPPED_SLOT) begin
          drv_stopped = 0;
          drv_maint.slot = !vote(sync_start);
        end
      end
      drv_maint.arm  = !vote(maint_armed);
      drv_maint.addr = MAINT_ADDR_W'(drv_ptr);
    end
    sync_maint = {drv_maint, drv_maint, drv_maint};
  end

  // A command waiting in a running tile takes the next slot, which then holds the pointer as
  // well. The tile flags the wait from a register in the slot's cycle, on every copy.
  bit run_cmd_wait;

  always @(posedge clk) begin
    if (rst_n && drv_maint.slot && !drv_maint.zero) begin
      if (vote(mem_wait) !== run_cmd_wait)
        fail($sformatf("waiting command %0b at a slot, expected %0b", vote(mem_wait),
                       run_cmd_wait));
      if (!vote(maint_armed) && !vote({mem_cmd[2].req, mem_cmd[1].req, mem_cmd[0].req})
          && !run_cmd_wait)
        drv_ptr = (drv_ptr + 1) % (2 * MEM_DEPTH);
      run_cmd_wait = 0;
    end
    if (!rst_n) run_cmd_wait = 0;
  end

  // STIMULUS HELPERS
  int next_sync;
  int stuck_addr;
  int stuck_bit;
  bit stuck_value;
  bit stuck_on;

  // A stuck cell is emulated by forcing its value back before every read edge.
  always @(negedge clk) begin
    if (stuck_on) begin
      logic [63:0] w;
      w = ram_word(0, stuck_addr);
      w[stuck_bit] = stuck_value;
      ram_put(0, stuck_addr, w);
    end
  end

  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_cycle(input int c);
    while (cyc < c) @(negedge clk);
    if (cyc != c) fail($sformatf("stimulus late for cycle %0d", c));
  endtask

  task automatic pulse_sync(input int kind, input tmr_bit_t copies);
    if (kind == 0) sync_start = copies;
    else if (kind == 1) sync_stop = copies;
    else sync_period = copies;
    @(negedge clk);
    sync_start  = '0;
    sync_stop   = '0;
    sync_period = '0;
  endtask

  task automatic start_run(input int period);
    ii = ii_t'(period);
    @(negedge clk);
    next_sync = cyc + period;
    pulse_sync(0, 3'b111);
  endtask

  task automatic run_periods(input int n);
    repeat (n) begin
      wait_cycle(next_sync);
      next_sync += int'(ii);
      pulse_sync(2, 3'b111);
    end
  endtask

  task automatic stop_run();
    wait_cycle(next_sync);
    pulse_sync(1, 3'b111);
    cycles(4);
  endtask

  task automatic wait_slot();
    @(negedge clk);
    while (!maint_slot) @(negedge clk);
  endtask

  task automatic drive_cmd(input bit we, input bit mem, input int addr, input logic [63:0] wdata,
                           input int tile);
    mem_cmd_t c;
    c.req = 1'b1;
    c.we = we;
    c.mem = mem;
    c.tile = TILE_ID_W'(tile);
    c.addr = MEM_ADDR_W'(addr);
    mem_cmd = {c, c, c};
    mem_wdata = wdata;
  endtask

  // One command, driven at a negedge, with its response checked RESP_LAT cycles later
  // The tile returns the raw codeword, which the array corrects, so the read result here comes
  // from the testbench decoder. The write data stays on the bus until the next command.
  task automatic mem_access(input bit we, input bit mem, input int addr, input logic [63:0] wdata,
                            input int tile, input bit exp_refused, output logic [63:0] rdata,
                            output bit ce, output bit ue);
    dec_t d;
    drive_cmd(we, mem, addr, wdata, tile);
    for (int j = 0; j <= RESP_LAT; j++) begin
      @(posedge clk);
      if (j < RESP_LAT && (mem_done || mem_refused)) fail($sformatf("early response at %0d", j));
      if (j == RESP_LAT) begin
        if (tile != TILE) begin
          if (mem_done || mem_refused) fail("response from a tile that was not addressed");
        end else if (exp_refused) begin
          if (!mem_refused || mem_done) fail("command not refused");
        end else begin
          if (!mem_done || mem_refused) fail("command not done");
        end
        if (mem_wgt !== (!we && !exp_refused && tile == TILE && mem))
          fail($sformatf("read-back memory flag %0b", mem_wgt));
        d     = decode(mem_code, mem ? WGT_DATA_W : SCHED_DATA_W);
        rdata = 64'(d.data);
        ce    = d.single;
        ue    = d.double_err;
      end
      @(negedge clk);
      mem_cmd = '0;
    end
  endtask

  task automatic write_word(input bit mem, input int addr, input logic [56:0] data);
    logic [63:0] rdata;
    bit ce;
    bit ue;
    if (mem) gold_wgt[addr] = data[52:0];
    else gold_sched[addr] = data;
    mem_access(1, mem, addr, code_of(mem, addr), TILE, 0, rdata, ce, ue);
    if (ram_word(mem, addr) != code_of(mem, addr)) fail($sformatf("write of word %0d lost", addr));
  endtask

  task automatic check_read(input bit mem, input int addr, input bit exp_ce, input bit exp_ue);
    logic [63:0] rdata;
    bit ce;
    bit ue;
    logic [63:0] expect_data;
    mem_access(0, mem, addr, '0, TILE, 0, rdata, ce, ue);
    expect_data = mem ? 64'(gold_wgt[addr]) : 64'(gold_sched[addr]);
    if (!exp_ue && rdata != expect_data)
      fail($sformatf("read of %0d/%0d gave %h, expected %h", mem, addr, rdata, expect_data));
    if (ce != exp_ce || ue != exp_ue)
      fail($sformatf(
           "read of %0d/%0d status ce %0b ue %0b, expected %0b %0b",
           mem,
           addr,
           ce,
           ue,
           exp_ce,
           exp_ue
           ));
  endtask

  // Direct loads bypass the command path, so no correction may still be pending
  task automatic settle();
    while (u_mem.u_maint.pend_q.loc.valid) @(negedge clk);
  endtask

  task automatic load_all();
    settle();
    for (int a = 0; a < MEM_DEPTH; a++) begin
      load_word(0, a, random_data(0));
      load_word(1, a, random_data(1));
    end
  endtask

  task automatic check_clean(input string what);
    int n;
    n = clean_words();
    if (n != 2 * MEM_DEPTH) fail($sformatf("%s: %0d of %0d words clean", what, n, 2 * MEM_DEPTH));
  endtask

  // TESTS
  task automatic test_reset();
    int busy_cycles;
    int first_free;
    logic [63:0] rdata;
    bit ce;
    bit ue;
    for (int a = 0; a < MEM_DEPTH; a++) begin
      ram_put(0, a, {$urandom(), $urandom()});
      ram_put(1, a, {$urandom(), $urandom()});
      gold_sched[a] = '0;
      gold_wgt[a]   = '0;
    end
    rst_n = 1'b0;
    cycles(4);
    rst_n = 1'b1;
    busy_cycles = 0;
    first_free = -1;
    fork
      begin
        for (int i = 0; i < INIT_CYCLES + 8; i++) begin
          @(posedge clk);
          if (stuck || lockstep_err) fail("event reported right after reset");
          if (maint.zero) begin
            busy_cycles++;
            if (first_free >= 0) fail("zeroing resumed");
          end else if (first_free < 0 && busy_cycles > 0) begin
            first_free = i;
          end
        end
      end
      begin
        cycles(10);
        mem_access(1, 0, 3, 64'hffff, TILE, 1, rdata, ce, ue);
        mem_access(0, 1, 3, '0, TILE, 1, rdata, ce, ue);
        cycles(INIT_CYCLES - 13 - 2 * (RESP_LAT + 1));
        mem_access(0, 0, 7, '0, TILE, 1, rdata, ce, ue);
      end
    join
    @(negedge clk);
    if (busy_cycles != INIT_CYCLES) fail($sformatf("zeroing took %0d cycles", busy_cycles));
    check_clean("after zeroing");
    check_read(0, 7, 0, 0);
    $display("test reset: zeroing %0d cycles", busy_cycles);
  endtask

  task automatic test_commands();
    logic [63:0] rdata;
    logic [63:0] old_word;
    bit ce;
    bit ue;
    int addr;
    int bit_idx;
    mem_cmd_t c;

    for (int i = 0; i < 12; i++) begin
      addr = int'($urandom_range(0, MEM_DEPTH - 1));
      write_word(i[0], addr, random_data(i[0]));
      check_read(i[0], addr, 0, 0);
    end

    for (int i = 0; i < 8; i++) begin
      addr = int'($urandom_range(0, MEM_DEPTH - 1));
      bit_idx = int'($urandom_range(0, code_width(i[0]) - 1));
      flip(i[0], addr, bit_idx);
      check_read(i[0], addr, 1, 0);
      flip(i[0], addr, (bit_idx + 1 + int'($urandom_range(0, code_width(i[0]) - 3))) % code_width(
           i[0]));
      check_read(i[0], addr, 0, 1);
      ram_put(i[0], addr, code_of(i[0], addr));
    end

    old_word = ram_word(0, 9);
    mem_access(1, 0, 9, ~old_word, TILE + 1, 0, rdata, ce, ue);
    if (ram_word(0, 9) != old_word) fail("write for another tile changed the word");

    // One disagreeing copy is outvoted
    gold_sched[11] = random_data(0);
    n_mismatch = 0;
    drive_cmd(1, 0, 11, code_of(0, 11), TILE);
    c = mem_cmd[1];
    c.addr = MEM_ADDR_W'(12);
    mem_cmd[1] = c;
    @(negedge clk);
    mem_cmd = '0;
    cycles(RESP_LAT + 1);
    if (ram_word(0, 11) != code_of(0, 11)) fail("voted command write lost");
    if (n_mismatch == 0) fail("disagreeing command copy not reported");
    check_read(0, 11, 0, 0);

    // Back-to-back commands keep one response per cycle. A write keeps its data on the bus
    // for the cycle after it, so the next write waits one command.
    gold_wgt[20] = 53'(random_data(1));
    gold_wgt[21] = 53'(random_data(1));
    fork
      begin
        drive_cmd(1, 1, 20, code_of(1, 20), TILE);
        @(negedge clk);
        drive_cmd(0, 1, 20, code_of(1, 20), TILE);
        @(negedge clk);
        drive_cmd(1, 1, 21, code_of(1, 21), TILE);
        @(negedge clk);
        drive_cmd(0, 1, 21, code_of(1, 21), TILE);
        @(negedge clk);
        drive_cmd(0, 0, 11, code_of(1, 21), TILE);
        @(negedge clk);
        mem_cmd = '0;
      end
      begin
        for (int j = 0; j < RESP_LAT + 5; j++) begin
          @(posedge clk);
          if ((j >= RESP_LAT) != mem_done) fail($sformatf("burst response %0d", j));
          if ((j == RESP_LAT + 1 || j == RESP_LAT + 3) != mem_wgt)
            fail($sformatf("burst memory flag %0d", j));
          if (j == RESP_LAT + 1 && mem_code != code_of(1, 20)) fail("burst read 20");
          if (j == RESP_LAT + 3 && mem_code != code_of(1, 21)) fail("burst read 21");
          if (j == RESP_LAT + 4 && mem_code != code_of(0, 11)) fail("burst read 11");
          if ((j == RESP_LAT || j == RESP_LAT + 2) && mem_code != '0) fail("write returned data");
        end
      end
    join
    $display("test commands done");
  endtask

  // A command in a running tile is no longer refused: it waits for the slot of the reserved
  // step, and the word of the other bank takes the new contents.
  task automatic test_run(input int period);
    logic [63:0] rdata;
    bit ce;
    bit ue;
    load_all();
    flip(0, period - 1, 5);
    flip(0, period - 1, 9);
    start_run(period);
    run_periods(2);
    wait_cycle(next_sync - 5);
    gold_sched[BANK_DEPTH+2] = random_data(0);
    fork
      run_periods(1);
      run_access(1, 0, BANK_DEPTH + 2, code_of(0, BANK_DEPTH + 2), rdata, ce, ue);
    join
    if (ram_word(0, BANK_DEPTH + 2) != code_of(0, BANK_DEPTH + 2))
      fail("write in a running tile lost");
    run_periods(1);
    stop_run();
    ram_put(0, period - 1, code_of(0, period - 1));
    if (n_lockstep != 0) fail("lockstep error in a clean run");
    $display("test run II %0d done", period);
  endtask

  // BANKS
  task automatic drive_base(input int base);
    sync_base = {3{mem_addr_t'(base)}};
  endtask

  // Both banks hold their own random program. The base may change only with a period sync.
  task automatic test_banks();
    int reads_before[MEM_BANKS];
    int mismatch_before;
    int upset_cycles;
    int sync_at;
    load_all();
    drive_base(BANK_DEPTH);
    cycles(3);
    reads_before = n_reads;
    start_run(16);
    run_periods(3);
    if (n_reads[0] != reads_before[0] || n_reads[1] - reads_before[1] != 3 * 15)
      fail($sformatf("base 128: %0d bank 0 and %0d bank 1 reads, expected 0 and 45",
                     n_reads[0] - reads_before[0], n_reads[1] - reads_before[1]));

    // Bank 0 for two periods, then bank 1 again. Each base is driven with its period sync.
    wait_cycle(next_sync);
    drive_base(0);
    reads_before = n_reads;
    run_periods(2);
    wait_cycle(next_sync);
    drive_base(BANK_DEPTH);
    run_periods(1);
    if (n_reads[0] - reads_before[0] != 2 * 15 || n_reads[1] - reads_before[1] != 0)
      fail($sformatf("base 0: %0d bank 0 and %0d bank 1 reads, expected 30 and 0",
                     n_reads[0] - reads_before[0], n_reads[1] - reads_before[1]));

    // One wrong copy on the wires across a period sync, then one copy register upset
    mismatch_before = n_mismatch;
    reads_before = n_reads;
    sync_at = next_sync;
    fork
      run_periods(2);
      begin
        wait_cycle(sync_at - 6);
        sync_base[1] = '0;
        cycles(12);
        drive_base(BANK_DEPTH);
        cycles(3);
        u_ctrl.base_copy_r[2] = ~u_ctrl.base_copy_r[2];
      end
    join
    upset_cycles = 12 + 1;
    if (n_reads[0] != reads_before[0]) fail("base copy upset moved a read into bank 0");
    if (n_mismatch - mismatch_before != upset_cycles)
      fail($sformatf("%0d mismatch cycles for %0d upset cycles of a base copy",
                     n_mismatch - mismatch_before, upset_cycles));
    stop_run();
    drive_base(0);
    cycles(3);
    $display("test banks: %0d bank 0 and %0d bank 1 reads", n_reads[0], n_reads[1]);
  endtask

  task automatic test_correct_on_read();
    int ce_before;
    load_all();
    flip(0, 3, 17);
    flip(1, 5, 50);
    flip(0, 12, 60);
    ce_before = n_exec_ce;
    start_run(32);
    run_periods(7);
    stop_run();
    if (n_exec_ce - ce_before < 3) fail("corrections on read not seen");
    if (ram_word(0, 3) != code_of(0, 3)) fail("schedule word 3 not written back");
    if (ram_word(1, 5) != code_of(1, 5)) fail("weight word 5 not written back");
    if (ram_word(0, 12) != code_of(0, 12)) fail("schedule word 12 not written back");
    $display("test correction on read: %0d corrected reads", n_exec_ce - ce_before);
  endtask

  // Words 8 to 10 carry a double error in the weight word only: a MAC step, a route-only step
  // and a capture-send-only step. Every one of them must execute as idle and raise the alarm.
  task automatic test_uncorrectable();
    logic [56:0] d;
    int ue_before;
    int idle_before;
    load_all();
    d = random_data(0);
    d[39] = 1'b1;
    load_word(0, 8, d);
    d = '0;
    d[56:54] = 3'd1;
    d[47:45] = 3'd2;
    load_word(0, 9, d);
    load_word(0, 10, '0);
    d = random_data(1);
    d[48] = 1'b0;
    load_word(1, 9, d);
    d = random_data(1);
    d[48] = 1'b1;
    load_word(1, 10, d);
    flip(0, 7, 1);
    flip(0, 7, 40);
    flip(1, 8, 2);
    flip(1, 8, 30);
    flip(1, 9, 3);
    flip(1, 9, 31);
    flip(1, 10, 48);
    flip(1, 10, 52);
    ue_before   = n_exec_ue;
    idle_before = n_ue_idle;
    start_run(16);
    run_periods(2);
    stop_run();
    if (n_exec_ue - ue_before != 12)
      fail($sformatf("%0d uncorrectable steps, expected 12", n_exec_ue - ue_before));
    if (n_ue_idle - idle_before != 12)
      fail($sformatf("%0d idle uncorrectable steps, expected 12", n_ue_idle - idle_before));
    load_all();
    $display("test uncorrectable done");
  endtask

  task automatic test_lockstep();
    int err_before;
    load_all();
    err_before = n_lockstep;
    start_run(16);
    run_periods(2);
    wait_cycle(next_sync - 1);
    next_sync = cyc + 16;
    pulse_sync(2, 3'b111);
    run_periods(2);
    if (n_lockstep - err_before != 1) fail("early period sync not reported");
    next_sync += 16;
    cycles(20);
    if (n_lockstep - err_before != 2) fail("missing period sync not reported");
    run_periods(1);
    wait_cycle(next_sync - 3);
    pulse_sync(2, 3'b101);
    next_sync = cyc - 1 + 16;
    run_periods(2);
    if (n_lockstep - err_before != 3) fail("second early period sync not reported");
    stop_run();
    $display("test lockstep: %0d errors", n_lockstep - err_before);
  endtask

  // Every word holds a single error. One pass reads every word at least once, and a correction
  // found while another is pending waits for a later pass.
  task automatic wait_clean(input string what, input int limit, output int passes);
    int slots;
    passes = 0;
    while (clean_words() != 2 * MEM_DEPTH && passes < limit) begin
      slots = n_slots;
      while (n_slots - slots < PASS_SLOTS) @(negedge clk);
      passes++;
    end
    cycles(3);
    check_clean(what);
  endtask

  task automatic test_scrub_all();
    int ce_before;
    int slots;
    int passes;
    load_all();
    for (int a = 0; a < MEM_DEPTH; a++) begin
      flip(0, a, int'($urandom_range(0, 63)));
      flip(1, a, int'($urandom_range(0, code_width(1) - 1)));
    end
    ce_before = n_scrub_ce;
    slots = n_slots;
    while (n_slots - slots < PASS_SLOTS) @(negedge clk);
    cycles(3);
    if (n_scrub_ce - ce_before < 2 * MEM_DEPTH)
      fail($sformatf(
           "scrub found %0d errors in %0d slots, expected at least %0d",
           n_scrub_ce - ce_before,
           PASS_SLOTS,
           2 * MEM_DEPTH
           ));
    wait_clean("after the stopped scrub", 8, passes);
    $display(
        "test scrub stopped: %0d errors found in the first %0d slots, clean after %0d more passes",
        n_scrub_ce - ce_before, PASS_SLOTS, passes);
  endtask

  task automatic test_scrub_running();
    int ce_before;
    int periods;
    load_all();
    for (int a = 15; a < MEM_DEPTH; a++) begin
      flip(0, a, int'($urandom_range(0, 63)));
      flip(1, a, int'($urandom_range(0, code_width(1) - 1)));
    end
    ce_before = n_scrub_ce;
    start_run(16);
    run_periods(PASS_SLOTS);
    if (n_scrub_ce - ce_before < 2 * (MEM_DEPTH - 15))
      fail($sformatf(
           "running scrub found %0d errors in %0d periods, expected at least %0d",
           n_scrub_ce - ce_before,
           PASS_SLOTS,
           2 * (MEM_DEPTH - 15)
           ));
    periods = PASS_SLOTS;
    while (clean_words() != 2 * MEM_DEPTH && periods < 8 * PASS_SLOTS) begin
      run_periods(PASS_SLOTS);
      periods += PASS_SLOTS;
    end
    stop_run();
    check_clean("after a running scrub");
    $display("test scrub running: %0d errors found, clean within %0d periods",
             n_scrub_ce - ce_before, periods);
  endtask

  task automatic test_stuck();
    int stuck_before;
    int ce_before;
    int slots;
    load_all();
    stuck_addr  = 20;
    stuck_bit   = 10;
    stuck_value = ~code_of(0, 20)[10];
    stuck_on    = 1;
    flip(1, 30, 7);
    flip(0, 50, 33);
    flip(0, 63, 62);
    stuck_before = n_stuck;
    ce_before = n_scrub_ce;
    slots = n_slots;
    while (n_slots - slots < 2 * PASS_SLOTS) @(negedge clk);
    if (n_stuck == stuck_before) fail("stuck bit not reported");
    if (n_stuck - stuck_before > 3) fail("stuck bit reported more than once a pass");
    if (ram_word(
            1, 30
        ) != code_of(
            1, 30
        ) || ram_word(
            0, 50
        ) != code_of(
            0, 50
        ) || ram_word(
            0, 63
        ) != code_of(
            0, 63
        ))
      fail("scrub stopped behind a stuck bit");
    if (n_scrub_ce - ce_before < 5) fail("scrub made no progress past the stuck bit");
    stuck_on = 0;
    @(negedge clk);
    ram_put(0, 20, code_of(0, 20));
    $display("test stuck: %0d stuck reports, %0d scrub corrections", n_stuck - stuck_before,
             n_scrub_ce - ce_before);
  endtask

  // A bit whose rewrite held is an ordinary cell again: a later upset of the same bit must be
  // corrected, not taken for a stuck bit.
  task automatic test_refault();
    int stuck_before;
    int slots;
    load_all();
    flip(0, 9, 13);
    slots = n_slots;
    while (n_slots - slots < 2 * PASS_SLOTS) @(negedge clk);
    if (ram_word(0, 9) != code_of(0, 9)) fail("first upset of the bit not corrected");
    stuck_before = n_stuck;
    flip(0, 9, 13);
    slots = n_slots;
    while (n_slots - slots < PASS_SLOTS) @(negedge clk);
    cycles(4);
    if (ram_word(0, 9) != code_of(0, 9)) fail("second upset of a repaired bit not corrected");
    if (n_stuck != stuck_before) fail("repaired bit taken for a stuck bit");
    $display("test refault done");
  endtask

  // A stuck bit in an executed word is found every period and must not hold up the scrub
  task automatic test_stuck_running();
    int stuck_before;
    int ce_before;
    load_all();
    stuck_addr  = 5;
    stuck_bit   = 20;
    stuck_value = ~code_of(0, 5)[20];
    stuck_on    = 1;
    for (int a = 15; a < MEM_DEPTH; a++) flip(1, a, int'($urandom_range(0, code_width(1) - 1)));
    stuck_before = n_stuck;
    ce_before = n_scrub_ce;
    start_run(16);
    run_periods(4 * PASS_SLOTS);
    stop_run();
    stuck_on = 0;
    if (n_stuck == stuck_before) fail("stuck bit in an executed word not reported");
    if (n_scrub_ce - ce_before < MEM_DEPTH - 15)
      fail($sformatf(
           "scrub found %0d errors behind a stuck bit, expected at least %0d",
           n_scrub_ce - ce_before,
           MEM_DEPTH - 15
           ));
    ram_put(0, 5, code_of(0, 5));
    check_clean("after a running scrub pass with a stuck bit");
    $display("test stuck running: %0d stuck reports, %0d scrub corrections",
             n_stuck - stuck_before, n_scrub_ce - ce_before);
  endtask

  task automatic test_write_over_scrub();
    logic [56:0] d;
    int guard;
    load_all();
    flip(0, 40, 12);
    guard = 0;
    @(negedge clk);
    while (!(maint_slot && !u_mem.u_maint.o_fix && u_mem.u_maint.o_addr == MEM_ADDR_W'(40)
             && u_mem.u_maint.o_mem == 1'b0) && guard < 20 * PASS_SLOTS * STOPPED_SLOT) begin
      @(negedge clk);
      guard++;
    end
    d = gold_sched[40];
    d[12] = ~d[12];
    gold_sched[40] = d;
    drive_cmd(1, 0, 40, code_of(0, 40), TILE);
    @(negedge clk);
    mem_cmd = '0;
    cycles(3);
    if (u_mem.u_maint.pend_q.loc.valid) fail("correction recorded from a stale scrub read");
    repeat (3) wait_slot();
    cycles(3);
    check_read(0, 40, 0, 0);

    // A pending correction is dropped by a write to its word
    flip(0, 41, 20);
    guard = 0;
    while (!(u_mem.u_maint.pend_q.loc.valid && u_mem.u_maint.pend_q.loc.addr == MEM_ADDR_W'(41))
           && guard < 20 * PASS_SLOTS * STOPPED_SLOT) begin
      @(negedge clk);
      guard++;
    end
    d = gold_sched[41];
    d[20] = ~d[20];
    write_word(0, 41, d);
    repeat (3) wait_slot();
    cycles(3);
    check_read(0, 41, 0, 0);
    $display("test write over scrub done");
  endtask

  // A write to a word whose rewrite is pending, with the command taking the port from one
  // cycle before to two cycles after the slot that would rewrite it. The new contents must
  // survive, and no correction or stuck report may follow from the old ones.
  task automatic test_write_pending(input int offset);
    logic [56:0] d;
    int stuck_before;
    int guard;
    int addr;
    load_all();
    addr = 30 + offset;
    flip(0, addr, 7 + offset);
    guard = 0;
    while (!(u_mem.u_maint.pend_q.armed && u_mem.u_maint.pend_q.loc.addr == MEM_ADDR_W'(addr))
           && guard < 2 * PASS_SLOTS * STOPPED_SLOT) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 2 * PASS_SLOTS * STOPPED_SLOT) fail("planted error never recorded");
    stuck_before = n_stuck;
    // The command reaches the port one cycle after it is driven.
    wait_cycle(last_slot + STOPPED_SLOT - 1 + offset);
    d = random_data(0);
    gold_sched[addr] = d;
    drive_cmd(1, 0, addr, code_of(0, addr), TILE);
    @(negedge clk);
    mem_cmd = '0;
    if (!u_mem.cmd_go) fail("write did not take the port");
    if (offset == -1 && (maint_slot || !u_mem.u_maint.pend_q.loc.valid))
      fail("write not ahead of the rewrite slot");
    if (offset == 0 && !maint_slot) fail("write not in the rewrite slot");
    if (offset == 1 && !u_mem.word_q.fix) fail("write not right after the rewrite");
    if (offset == 2 && !(u_mem.u_maint.watch_q.loc.valid && u_mem.u_maint.watch_q.loc.addr == MEM_ADDR_W'(addr)))
      fail("write not during the watch of the rewrite");
    repeat (4) begin
      wait_slot();
      if (u_mem.u_maint.pend_q.loc.valid && u_mem.u_maint.pend_q.loc.addr == MEM_ADDR_W'(addr))
        fail($sformatf("correction of the old word still pending, offset %0d", offset));
    end
    cycles(3);
    if (ram_word(0, addr) != code_of(0, addr))
      fail($sformatf("written word lost, offset %0d", offset));
    if (n_stuck != stuck_before) fail($sformatf("stuck bit reported, offset %0d", offset));
    check_read(0, addr, 0, 0);
    $display("test write with a rewrite pending, offset %0d done", offset);
  endtask

  // A start while a scrub read of a word with a single error is in the decode stage (delay 0)
  // or in the check stage (delay 1). Step 0 must execute from its own word, and the scrub
  // result must still repair the scrubbed word. The slot's access is made in the cycle its
  // sync is at the tile input, so the word is planted in that cycle, after the sync is driven.
  task automatic test_start_in_scrub(input int delay);
    int ce_before;
    int addr;
    bit mem;
    load_all();
    @(negedge clk);
    #2;
    while (!(u_mem.maint_go && !u_mem.maint_fix)) begin
      @(negedge clk);
      #2;
    end
    addr = int'(u_mem.maint_addr);
    mem  = u_mem.maint_mem;
    flip(mem, addr, 3 + delay);
    ce_before = n_scrub_ce;
    ii = ii_t'(16);
    @(negedge clk);
    repeat (delay) @(negedge clk);
    next_sync = cyc + 16;
    pulse_sync(0, 3'b111);
    if (!rd_en_ahead || rd_addr_ahead != '0) fail("start did not issue step 0");
    if (delay == 0 && !u_mem.word_q.scrub) fail("scrub read not in the decode stage at the start");
    if (delay == 1 && !(u_mem.u_maint.chk_q.checked && u_mem.u_maint.chk_q.found))
      fail("scrub read not in the check stage at the start");
    run_periods(2);
    stop_run();
    cycles(2);
    if (n_scrub_ce - ce_before != 1)
      fail($sformatf("%0d scrub corrections, expected 1", n_scrub_ce - ce_before));
    if (ram_word(mem, addr) != code_of(mem, addr))
      fail($sformatf("scrubbed word %0d/%0d not repaired, delay %0d", mem, addr, delay));
    check_clean("after a start behind a scrub read");
    $display("test start during a scrub read, delay %0d, word %0d/%0d done", delay, mem, addr);
  endtask

  task automatic test_start_in_slot();
    int slot_cycle;
    load_all();
    flip(0, 0, 4);
    while (!(u_mem.u_maint.pend_q.loc.valid && u_mem.u_maint.pend_q.loc.addr == '0))
      @(negedge clk);
    slot_cycle = last_slot;
    ii = ii_t'(16);
    wait_cycle(slot_cycle + STOPPED_SLOT - 1);
    next_sync = cyc + 16;
    pulse_sync(0, 3'b111);
    @(negedge clk);
    if (!u_mem.u_maint.pend_q.loc.valid) fail("correction no longer pending at the start");
    if (ram_word(0, 0) == code_of(0, 0)) fail("maintenance took the start slot");
    run_periods(2);
    stop_run();
    if (ram_word(0, 0) != code_of(0, 0)) fail("correction not done after the start");
    $display("test start in slot done");
  endtask

  task automatic test_upset();
    int mismatch_ref;
    mismatch_ref = n_mismatch;
    @(negedge clk);
    u_ctrl.u_step.copy1_r = ~u_ctrl.u_step.copy1_r;
    u_mem.u_maint.u_chk.copy2_r = ~u_mem.u_maint.u_chk.copy2_r;
    cycles(3);
    if (n_mismatch == mismatch_ref) fail("register upset not reported");
    start_run(16);
    u_mem.u_dec_ctrl.copy0_r = ~u_mem.u_dec_ctrl.copy0_r;
    run_periods(2);
    stop_run();
    $display("test upset done");
  endtask

  `include "tb_tile_mem_run.svh"
  `include "tb_tile_mem_resp.svh"
  `include "tb_tile_mem_defer.svh"

  initial begin
    void'($urandom(SEED));
    errors       = 0;
    cyc          = 0;
    model_ok     = 0;
    run_m        = 0;
    count_m      = 0;
    stuck_on     = 0;
    stuck_addr   = 0;
    stuck_bit    = 0;
    stuck_value  = 0;
    rst_n        = 1'b0;
    sync_start   = '0;
    sync_stop    = '0;
    sync_period  = '0;
    prev_start   = '0;
    prev_stop    = '0;
    prev_period  = '0;
    ii           = ii_t'(16);
    mem_cmd      = '0;
    mem_wdata    = '0;
    sync_maint   = '0;
    sync_base    = '0;
    base_wire_q  = '0;
    base_reg_q   = '0;
    n_reads      = '{default: 0};
    exec_pipe[0] = '0;
    exec_pipe[1] = '0;
    slot_ref     = 0;
    slot_exact   = 0;
    last_slot    = 0;
    n_ue_idle    = 0;
    run_cmd_wait = 0;

    test_reset();
    test_commands();
    test_run(16);
    test_run(32);
    test_run(64);
    test_banks();
    test_correct_on_read();
    test_uncorrectable();
    test_lockstep();
    test_scrub_all();
    test_scrub_running();
    test_stuck();
    test_refault();
    test_stuck_running();
    test_write_over_scrub();
    test_start_in_slot();
    for (int offset = -1; offset <= 2; offset++) test_write_pending(offset);
    test_start_in_scrub(0);
    test_start_in_scrub(1);
    test_upset();
    test_resp_upset();
    test_deferred_scrub();
    for (int offset = -1; offset <= 1; offset++) begin
      test_slot_write(1, 0, offset);
      test_slot_write(0, 0, offset);
    end
    test_slot_write(1, 1, 1);
    test_slot_write(0, 1, 1);
    test_run_banks(16, 0);
    test_run_banks(16, 1);
    test_run_banks(33, 1);
    test_run_rewrite(16);
    test_run_rewrite(24);
    test_run_write_pending(0);
    test_run_write_pending(1);
    test_run_stop();
    test_scrub_fault(0);
    test_scrub_fault(1);

    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

  initial begin
    repeat (8_000_000) @(posedge clk);
    $fatal(1, "FAIL: time-out");
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on BLKSEQ */

endmodule
