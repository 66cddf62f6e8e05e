// DEFERRED SLOT ACCESS
// A read command on the port in the cycle a stopped slot would make its access defers the
// scrub read to the slot's own cycle. A write to the scrubbed word in the next cycle must
// cancel the single error that the deferred read finds, so no correction writes over it.
task automatic test_deferred_scrub();
  int slot_cycle;
  int addr;
  bit mem;
  logic [63:0] rdata;
  load_all();
  settle();
  wait_slot();
  @(negedge clk);
  slot_cycle = last_slot + STOPPED_SLOT;
  wait_cycle(slot_cycle - 2);
  addr = drv_ptr / 2;
  mem  = 1'(drv_ptr % 2);
  flip(mem, addr, 4);
  drive_cmd(0, !mem, (addr + 5) % MEM_DEPTH, '0, TILE);
  @(negedge clk);
  mem_cmd = '0;
  #2;
  if (!u_mem.cmd_go || !u_mem.slot_early) fail("read command not in the cycle of the slot access");
  @(negedge clk);
  #2;
  if (!(u_mem.slot_late && u_mem.maint_go && !u_mem.maint_fix))
    fail("scrub read not deferred to the slot's own cycle");
  if (mem) gold_wgt[addr] = 53'(random_data(1));
  else gold_sched[addr] = random_data(0);
  drive_cmd(1, mem, addr, code_of(mem, addr), TILE);
  @(negedge clk);
  mem_cmd = '0;
  if (!u_mem.cmd_go) fail("write did not take the port after the deferred read");
  @(negedge clk);
  if (!u_mem.word_q.scrub || !u_mem.word_q.written[mem])
    fail("deferred read not marked as written over");
  repeat (4) begin
    @(negedge clk);
    if (u_mem.u_maint.pend_q.loc.valid) fail("error of the overwritten word recorded");
  end
  repeat (3) wait_slot();
  cycles(3);
  if (ram_word(mem, addr) != code_of(mem, addr)) fail("written word changed by maintenance");
  check_read(mem, addr, 0, 0);
  check_clean("after a write behind a deferred scrub read");
  $display("test deferred scrub read, word %0d/%0d done", mem, addr);
endtask
