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

// WRITE AROUND THE SLOT OF A PENDING CORRECTION
// A write to a word whose correction is pending reaches the tile input one cycle before, in,
// or one cycle after the cycle its slot sync is at the input. With armed set the slot would
// rewrite the word, otherwise it arms the correction. With deferred set a read of another word
// takes the port in the slot's access cycle first, so the slot moves one cycle on. The written
// word must read back exactly, with no correction, scrub error or stuck bit after it.
task automatic test_slot_write(input bit armed, input bit deferred, input int offset);
  int slot_cycle;
  int addr;
  int guard;
  int ce_before;
  int stuck_before;
  load_all();
  addr = 20 + 3 * offset + 2 * int'(armed) + int'(deferred);
  flip(0, addr, 9);
  guard = 0;
  while (!(u_mem.u_maint.pend_q.loc.valid && u_mem.u_maint.pend_q.loc.addr == MEM_ADDR_W'(addr)
           && u_mem.u_maint.pend_q.armed == armed) && guard < 2 * PASS_SLOTS * STOPPED_SLOT) begin
    @(negedge clk);
    guard++;
  end
  if (guard >= 2 * PASS_SLOTS * STOPPED_SLOT) fail("planted error never recorded");
  stuck_before = n_stuck;

  // Access cycle of the next slot, one before its copy register holds it
  slot_cycle = last_slot + STOPPED_SLOT;
  if (deferred) begin
    wait_cycle(slot_cycle - 2);
    drive_cmd(0, 1, (addr + 7) % MEM_DEPTH, '0, TILE);
    @(negedge clk);
    mem_cmd = '0;
  end
  wait_cycle(slot_cycle - 1 + offset);
  gold_sched[addr] = random_data(0);
  drive_cmd(1, 0, addr, code_of(0, addr), TILE);
  #2;
  if (offset == 0 && !(u_mem.i_maint_next.slot && u_mem.cmd_next_hit))
    fail("write not at the input with the slot sync");
  if (offset == 1 && deferred && !(u_mem.slot_late && u_mem.maint_go && u_mem.maint_fix == armed))
    fail("slot access not deferred next to the write");
  if (offset == 1 && !deferred && !maint_slot) fail("write not at the input after the slot sync");
  @(negedge clk);
  mem_cmd = '0;
  #2;
  if (!u_mem.cmd_go) fail("write did not take the port");
  if (offset == -1 && !u_mem.slot_early) fail("write not on the port in the slot access cycle");
  cycles(4);
  ce_before = n_scrub_ce;

  repeat (4) begin
    wait_slot();
    if (u_mem.u_maint.pend_q.loc.valid && u_mem.u_maint.pend_q.loc.addr == MEM_ADDR_W'(addr))
      fail($sformatf("correction of the old word pending, armed %0b deferred %0b offset %0d",
                     armed, deferred, offset));
  end
  cycles(3);
  if (ram_word(0, addr) != code_of(0, addr))
    fail($sformatf("written word changed, armed %0b deferred %0b offset %0d", armed, deferred,
                   offset));
  if (n_stuck != stuck_before)
    fail($sformatf("stuck bit reported, armed %0b deferred %0b offset %0d", armed, deferred,
                   offset));
  if (n_scrub_ce != ce_before)
    fail($sformatf("scrub error after the write, armed %0b deferred %0b offset %0d", armed,
                   deferred, offset));
  check_read(0, addr, 0, 0);
  check_clean("after a write around the slot of a pending correction");
  $display("test write around the slot, armed %0b deferred %0b offset %0d done", armed, deferred,
           offset);
endtask
