// COMMANDS IN A RUNNING TILE
// A command that reaches a running tile waits for the next maintenance slot at the tile input
// after its own cycle there, takes the port in that slot's access cycle instead of the scrub or
// rewrite, and answers RESP_LAT - 1 cycles later. The pointer holds over that slot. The model
// keeps checking every execution read around it.
task automatic run_access(input bit we, input bit mem, input int addr, input logic [63:0] wdata,
                          output logic [63:0] rdata, output bit ce, output bit ue);
  int   taken;
  bit   seen;
  dec_t d;
  drive_cmd(we, mem, addr, wdata, TILE);
  taken = -1;
  seen  = 0;
  rdata = '0;
  ce    = 0;
  ue    = 0;
  for (int j = 0; j < 2 * II_MAX && !seen; j++) begin
    @(posedge clk);
    if (mem_done || mem_refused) begin
      seen = 1;
      if (mem_refused) fail($sformatf("command to %0d/%0d refused in a running tile", mem, addr));
      if (taken < 0 || j != taken + RESP_LAT - 1)
        fail($sformatf("running command answered %0d cycles after its slot", j - taken));
      if (mem_wgt !== (!we && mem)) fail($sformatf("read-back memory flag %0b", mem_wgt));
      d     = decode(mem_code, mem ? WGT_DATA_W : SCHED_DATA_W);
      rdata = 64'(d.data);
      ce    = d.single;
      ue    = d.double_err;
    end else if (taken < 0 && j >= 1 && drv_maint.slot && !drv_maint.zero) begin
      taken = j;
    end
    @(negedge clk);
    if (j == 0) begin
      mem_cmd      = '0;
      run_cmd_wait = 1;
    end
    #2;
    if (run_cmd_wait && drv_maint.slot && !drv_maint.zero) begin
      if (!u_mem.cmd_go) fail("waiting command did not take the slot");
      if (u_mem.maint_go) fail("maintenance used the slot of a waiting command");
    end
  end
  if (!seen) fail($sformatf("no answer to a command to %0d/%0d in a running tile", mem, addr));
endtask

task automatic run_write(input bit mem, input int addr);
  logic [63:0] rdata;
  bit ce;
  bit ue;
  if (mem) gold_wgt[addr] = 53'(random_data(1));
  else gold_sched[addr] = random_data(0);
  run_access(1, mem, addr, code_of(mem, addr), rdata, ce, ue);
  if (ram_word(mem, addr) != code_of(mem, addr))
    fail($sformatf("write of %0d/%0d in a running tile lost", mem, addr));
endtask

task automatic run_read(input bit mem, input int addr);
  logic [63:0] rdata;
  logic [63:0] expect_data;
  bit ce;
  bit ue;
  run_access(0, mem, addr, '0, rdata, ce, ue);
  expect_data = mem ? 64'(gold_wgt[addr]) : 64'(gold_sched[addr]);
  if (rdata != expect_data || ce || ue)
    fail($sformatf("running read of %0d/%0d gave %h ce %0b ue %0b, expected %h", mem, addr,
                   rdata, ce, ue, expect_data));
endtask

// Reads and writes of the other bank at random points of the period while one bank runs
task automatic test_run_banks(input int period, input int bank);
  int addr;
  int ptr_before;
  int slots_before;
  load_all();
  drive_base(bank * BANK_DEPTH);
  start_run(period);
  ptr_before = drv_ptr;
  fork
    run_periods(30);
    begin
      run_periods(1);
      for (int i = 0; i < 12; i++) begin
        cycles(int'($urandom_range(0, period - 1)));
        addr = (1 - bank) * BANK_DEPTH + int'($urandom_range(0, BANK_DEPTH - 1));
        if (i % 3 == 2) begin
          run_read(i[0], addr);
        end else begin
          run_write(i[0], addr);
          run_read(i[0], addr);
        end
      end
    end
  join
  stop_run();
  drive_base(0);
  check_clean("after commands in a running tile");
  $display("test running commands, II %0d, bank %0d running, pointer %0d to %0d done", period,
           bank, ptr_before, drv_ptr);
endtask

// A rewrite armed for the slot that a command takes stays armed and is made in the next slot
task automatic test_run_rewrite(input int period);
  int guard;
  int addr;
  load_all();
  drive_base(0);
  addr = 3;
  flip(0, addr, 11);
  start_run(period);
  fork
    run_periods(10);
    begin
      guard = 0;
      while (!(u_mem.u_maint.pend_q.armed && u_mem.u_maint.pend_q.loc.addr == MEM_ADDR_W'(addr))
             && guard < 4 * period) begin
        @(negedge clk);
        guard++;
      end
      if (guard >= 4 * period) fail("executed error never armed");
      run_write(1, BANK_DEPTH + 9);
      if (!(u_mem.u_maint.pend_q.loc.valid && u_mem.u_maint.pend_q.armed))
        fail("armed rewrite dropped by the command in its slot");
      if (ram_word(0, addr) == code_of(0, addr)) fail("rewrite made in the command's slot");
      guard = 0;
      while (!(u_mem.maint_go && u_mem.maint_fix) && guard < 2 * period) begin
        @(negedge clk);
        #2;
        guard++;
      end
      if (guard >= 2 * period) fail("armed rewrite not made in the next slot");
      if (!drv_maint.slot) fail("rewrite outside a slot");
      cycles(2);
      if (ram_word(0, addr) != code_of(0, addr)) fail("executed word not repaired");
    end
  join
  stop_run();
  check_clean("after a rewrite moved by a command");
  $display("test running rewrite behind a command, II %0d done", period);
endtask

// A write in a running tile to a shadow word whose correction is pending, before (armed 0) or
// after (armed 1) the slot that arms it. The command takes the slot that would arm or rewrite.
task automatic test_run_write_pending(input bit armed);
  int guard;
  int addr;
  int stuck_before;
  int ce_before;
  load_all();
  drive_base(0);
  start_run(16);
  fork
    run_periods(2 * 4 * MEM_DEPTH / 2 + 80);
    begin
      guard = 0;
      while (!(drv_ptr >= 2 * BANK_DEPTH && drv_ptr < 2 * MEM_DEPTH - 8)) @(negedge clk);
      addr = drv_ptr / 2 + 2;
      flip(0, addr, 6);
      while (!(u_mem.u_maint.pend_q.loc.valid && u_mem.u_maint.pend_q.loc.addr == MEM_ADDR_W'(addr)
               && u_mem.u_maint.pend_q.armed == armed) && guard < 40 * 16) begin
        @(negedge clk);
        guard++;
      end
      if (guard >= 40 * 16) fail("planted shadow error never recorded");
      stuck_before = n_stuck;
      run_write(0, addr);
      if (u_mem.u_maint.pend_q.loc.valid && u_mem.u_maint.pend_q.loc.addr == MEM_ADDR_W'(addr))
        fail($sformatf("correction of a written word still pending, armed %0b", armed));
      ce_before = n_scrub_ce;
      repeat (6 * 16) @(negedge clk);
      if (ram_word(0, addr) != code_of(0, addr))
        fail($sformatf("written word changed after the write, armed %0b", armed));
      if (n_stuck != stuck_before) fail("stuck bit reported after a running write");
      if (n_scrub_ce != ce_before) fail("scrub error after a running write");
      run_read(0, addr);
    end
  join
  stop_run();
  check_clean("after a running write over a pending correction");
  $display("test running write over a pending correction, armed %0b, word %0d done", armed,
           addr);
endtask

// A command that reaches the tile with the last slot before a stop waits past it and is
// made once the tile has stopped.
task automatic test_run_stop();
  bit seen;
  int addr;
  load_all();
  drive_base(0);
  start_run(16);
  run_periods(2);
  addr = BANK_DEPTH + 5;
  gold_sched[addr] = random_data(0);
  wait_cycle(next_sync - 1);
  #2;
  if (!drv_maint.slot) fail("slot not at the input one cycle before the sync");
  drive_cmd(1, 0, addr, code_of(0, addr), TILE);
  seen = 0;
  fork
    stop_run();
    begin
      @(negedge clk);
      mem_cmd = '0;
      for (int j = 0; j < 8 && !seen; j++) begin
        @(posedge clk);
        if (mem_refused) fail("command refused at the stop");
        if (mem_done) seen = 1;
      end
    end
  join
  if (!seen) fail("command across a stop not answered");
  if (running) fail("tile still running after the stop");
  if (ram_word(0, addr) != code_of(0, addr)) fail("write across a stop lost");
  check_clean("after a command across a stop");
  $display("test command across a stop done");
endtask

// A double error found by scrub names its word and memory with the event
task automatic test_scrub_fault(input int bank);
  int addr;
  bit mem;
  int guard;
  bit seen;
  load_all();
  mem  = 1'(bank);
  addr = bank * BANK_DEPTH + 17;
  flip(mem, addr, 2);
  flip(mem, addr, 30);
  seen  = 0;
  guard = 0;
  while (!seen && guard < 2 * PASS_SLOTS * STOPPED_SLOT) begin
    @(posedge clk);
    guard++;
    if (scrub_ue) begin
      seen = 1;
      if (int'(scrub_ue_addr) != addr || scrub_ue_mem != mem)
        fail($sformatf("double error at %0d/%0d reported at %0d/%0d", mem, addr, scrub_ue_mem,
                       scrub_ue_addr));
    end
  end
  if (!seen) fail("planted double error not found by scrub");
  @(negedge clk);
  ram_put(mem, addr, code_of(mem, addr));
  check_clean("after a scrub fault");
  $display("test scrub fault address, word %0d/%0d done", mem, addr);
endtask
