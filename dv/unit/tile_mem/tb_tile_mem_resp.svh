// RESPONSE REGISTER UPSETS
// One copy of the done and refused register, or of the scrub event register, is overwritten
// for one cycle. The voted outputs must stay exactly as due and the mismatch must be reported.
task automatic upset_resp_copy(input int copy, input logic [1:0] value);
  case (copy)
    0: u_mem.u_resp.copy0_r = value;
    1: u_mem.u_resp.copy1_r = value;
    default: u_mem.u_resp.copy2_r = value;
  endcase
endtask

task automatic check_upset_response(input string what, input bit exp_done, input bit exp_refused);
  #1;
  if (mem_done !== exp_done || mem_refused !== exp_refused)
    fail($sformatf("%s: done %0b refused %0b, expected %0b %0b", what, mem_done, mem_refused,
                   exp_done, exp_refused));
  if (!mem_mismatch) fail($sformatf("%s: disagreeing copy not reported", what));
endtask

// A command is driven at a negedge and its response is held from the third edge after it.
task automatic command_with_upset(input bit we, input bit mem, input int addr, input int copy,
                                  input logic [1:0] value, input bit exp_refused);
  drive_cmd(we, mem, addr, code_of(mem, addr), TILE);
  @(negedge clk);
  mem_cmd = '0;
  repeat (RESP_LAT - 1) @(negedge clk);
  upset_resp_copy(copy, value);
  check_upset_response($sformatf("command to word %0d, copy %0d", addr, copy), !exp_refused,
                       exp_refused);
  if (!we && !exp_refused && mem_code != ram_word(mem, addr)) fail("read-back changed by upset");
  @(negedge clk);
  if (mem_done || mem_refused) fail("response held for a second cycle");
endtask

task automatic test_resp_upset();
  int mismatch_ref;

  // Nothing in flight
  for (int k = 0; k < 3; k++) begin
    for (int v = 1; v < 4; v++) begin
      mismatch_ref = n_mismatch;
      @(negedge clk);
      upset_resp_copy(k, 2'(v));
      check_upset_response($sformatf("idle, copy %0d value %0d", k, v), 0, 0);
      @(negedge clk);
      if (n_mismatch == mismatch_ref) fail("idle response upset not counted");
    end
  end

  // A read and a write in flight, each copy losing its done bit or gaining a refused one
  for (int k = 0; k < 3; k++) begin
    command_with_upset(0, k[0], 3 + k, k, 2'b00, 0);
    command_with_upset(0, !k[0], 7 + k, k, 2'b11, 0);
    gold_sched[13+k] = random_data(0);
    command_with_upset(1, 0, 13 + k, k, 2'b01, 0);
    if (ram_word(0, 13 + k) != code_of(0, 13 + k)) fail("write lost with a response upset");
  end

  // A refused command, each copy losing its refused bit or gaining a done one. Only a tile
  // that zeroes its memories refuses, so the commands are sent during the zeroing after a reset.
  for (int a = 0; a < MEM_DEPTH; a++) begin
    gold_sched[a] = '0;
    gold_wgt[a]   = '0;
  end
  rst_n = 1'b0;
  cycles(4);
  rst_n = 1'b1;
  cycles(10);
  command_with_upset(0, 0, 2, 0, 2'b00, 1);
  command_with_upset(0, 1, 2, 1, 2'b11, 1);
  command_with_upset(1, 0, 2, 2, 2'b10, 1);
  cycles(INIT_CYCLES);
  check_clean("after zeroing with refused commands");

  // Scrub event copies
  for (int k = 0; k < 3; k++) begin
    @(negedge clk);
    case (k)
      0: u_mem.u_maint.u_event.copy0_r = '1;
      1: u_mem.u_maint.u_event.copy1_r = '1;
      default: u_mem.u_maint.u_event.copy2_r = '1;
    endcase
    #1;
    if (scrub_ce || scrub_ue || stuck) fail($sformatf("event raised by an upset of copy %0d", k));
    if (!mem_mismatch) fail("disagreeing event copy not reported");
  end
  $display("test response upset done");
endtask
