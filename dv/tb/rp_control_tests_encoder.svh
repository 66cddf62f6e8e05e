`include "rp_control_tests.svh"

localparam int CUT_FRAMES = 8;  // frames before each cut
localparam int DRAIN_OFFPHASE = 6;  // off-phase strobe, cycles after the last accepted one
localparam int RESPONSE_OFFSET_FIRST = -1;  // upset cycles around S of the MEM_CMD write
localparam int RESPONSE_OFFSET_LAST = 7;
localparam int RESPONSE_IDLE_GAP = 64;
localparam int WGT_DATA_BYTES = (WGT_DATA_W + 7) / 8;
localparam int SCHED_DATA_BYTES = (SCHED_DATA_W + 7) / 8;
localparam int STAGING_W = 8 * SCHED_DATA_BYTES;  // bytes fetched after a read, to keep the bus time short
localparam int MEM_STATUS_FIELDS = 5;
localparam logic [7:0] MEM_STATUS_ANSWER = 8'(1 << MEM_STATUS_DONE);


function automatic void expected_packet(rp_frame f, output logic [31:0] words[5]);
  words[0] = {HEADER_MARK, f.tag, 12'h000, f.flags};
  for (int n = 0; n < LATENTS; n++) words[1+n/4][8*(n%4)+:8] = f.latent[n];
endfunction

// RESET ON A LATER WORD OF A PACKET
// Reset asserted while word WORD is on the uplink: one more word leaves, then the block resets
task automatic cut_on_word(int word);
  rp_frame victim;
  longint header = -1;
  logic [31:0] expected[5];
  int words_out = word + 2 < 5 ? word + 2 : 5;
  int cut_before = u_up.cut_packets;

  foreach (sb.pending[i])
    if (header < 0 && sb.pending[i].strobe + sb.header_offset > cycle + 2) begin
      victim = sb.pending[i];
      header = victim.strobe + sb.header_offset;
    end
  sb.check(header > 0, $sformatf("word %0d: no packet left to cut", word));
  if (header < 0) finish_test();
  expected_packet(victim, expected);

  capture_on = 0;
  capture_words.delete();
  capture_first.delete();
  u_up.expect_cut = 1;
  wait_until(header - 1);
  capture_on = 1;
  wait_until(header + word);
  sb.check(up_valid === 1'b1 && up_first === 1'b0, $sformatf("word %0d of tag %0d not on the uplink at cycle %0d", word,
                                                             victim.tag, cycle));
  rst_n = 0;
  wait_until(header + word + 2);
  uplink_quiet = 1;
  sb.check(up_valid === 1'b0, $sformatf("word %0d: uplink valid two edges after reset", word));
  @(negedge clk);
  capture_on = 0;
  $display("cycle %0d: reset on word %0d of tag %0d, %0d words out, %0d frames in flight", cycle, word, victim.tag,
           capture_words.size(), sb.pending.size());

  // Words up to the cut are those of the packet
  sb.check(capture_words.size() == words_out, $sformatf("word %0d: %0d words of tag %0d left, expected %0d", word,
                                                        capture_words.size(), victim.tag, words_out));
  foreach (capture_words[i])
    if (i < 5)
      sb.check(capture_words[i] === expected[i] && capture_first[i] == (i == 0),
               $sformatf("word %0d: uplink word %0d is %h first %b, expected %h", word, i, capture_words[i],
                         capture_first[i], expected[i]));
  if (words_out < 5)
    sb.check(u_up.cut_packets == cut_before + 1 && u_up.cut_words == words_out,
             $sformatf("word %0d: %0d packets cut, the last after %0d words", word, u_up.cut_packets - cut_before,
                       u_up.cut_words));
  else begin
    bit received = u_up.cut_packets == cut_before;
    foreach (sb.pending[i]) if (sb.pending[i].seq == victim.seq) received = 0;
    sb.check(received, $sformatf("word %0d: packet of tag %0d not received whole", word, victim.tag));
  end

  sb.flush();
  u_up.flush();
  u_up.expect_cut = 0;
  repeat (3) @(negedge clk);
  rst_n = 1;

  // INIT with reset values and a quiet uplink
  wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT after reset");
  check_core_config(8'(CTRL_RESET), II_RESET, 0, 0, reset_links(), $sformatf("word %0d, after reset", word));
  check_counter(CNT_DROPPED, 0, "DROPPED");
  uplink_quiet = 0;
  sb.check(quiet_violations == 0, $sformatf("%0d uplink words after reset", quiet_violations));
endtask

// The first packet after reset is whole and carries no tag gap, though the tag jumped
task automatic check_first_after_reset(logic [TAG_W-1:0] tag, int word);
  sb.check(capture_words.size() >= 5 && capture_first[0] && capture_words[0][23:16] == tag &&
           capture_words[0][3:0] == 4'h0 && !capture_first[1] && !capture_first[4],
           $sformatf("word %0d: first header after reset %h, expected tag %0d and no flag", word,
                     capture_words.size() > 0 ? capture_words[0] : 32'hx, tag));
endtask

task automatic test_reset_cut_words();
  logic [TAG_W-1:0] first_tag;

  bring_up();
  for (int word = 1; word <= 5; word++) begin
    u_fe.run(CUT_FRAMES);
    if (word > 1) check_first_after_reset(first_tag, word - 1);
    if (word == 5) break;
    cut_on_word(word);

    load_configuration();
    u_fe.jump_tag(word + 3);
    first_tag = u_fe.tag;
    capture_words.delete();
    capture_first.delete();
    capture_on = 1;
    arm();
  end
  drain();
  capture_on = 0;
  $display("reset on words 1 to 4 of a packet, %0d edges with reset after a latent word", cut_cover_hits);
  sb.check(cut_cover_hits >= 3, $sformatf("reset met a latent word %0d times, expected 3", cut_cover_hits));
endtask

// RUN CLEARED IN DRAIN

task automatic test_drain_stop();
  longint started;
  longint acted;
  longint offphase;
  longint target;
  longint last_read;
  longint config_at;
  longint avoid[$];
  int duration;
  int frames;
  int invalid;
  int from;
  byte unsigned status;
  int value;

  u_i2c.fast_bus();
  u_i2c.negedge_drive = 1;
  apply_reset(4);
  wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT");
  load_configuration();

  // Bus time of a one-byte write, from a CTRL write that keeps its value
  started = cycle;
  timed_write(ADDR_CTRL, ctrl_signed, acted);
  duration = int'(acted - started);
  wait (!i2c_request);
  arm();

  // Off-phase strobe after the last frame, RUN cleared while frames are in flight
  frames = 4 + (duration + cfg_ii - 1) / cfg_ii;
  offphase = slot(frames - 1) + DRAIN_OFFPHASE;
  avoid.push_back(slot(0) + 1);
  avoid.push_back(slot(0) + sb.read_offset);
  target = safe_cycle(offphase + 4, avoid);
  last_read = slot(frames - 1) + sb.read_offset;
  sb.check(target + SAFE_DISTANCE <= last_read, $sformatf("RUN clear at %0d leaves no frame in flight", target));
  fork
    begin
      u_fe.run(frames);
      u_fe.offphase(DRAIN_OFFPHASE - cfg_ii);
    end
    begin
      wait_until(target - duration);
      timed_write(ADDR_CTRL, ctrl_signed, acted);
      sb.check(acted == target, $sformatf("RUN cleared at cycle %0d, aimed at %0d", acted, target));
      wait_until(acted - 1);
      sb.check(bd_state() == SEQ_DRAIN, $sformatf("state %0d when RUN is cleared, expected DRAIN", bd_state()));
      invalid = sb.invalidate_in_flight(acted);
      $display("cycle %0d: RUN cleared in DRAIN, %0d frames in flight, off-phase strobe at %0d", acted, invalid, offphase);
      sb.check(invalid > 0, "no frame in flight when RUN was cleared");
    end
  join
  u_fe.stray_strobes(acted + 1, 1);
  sb.check(bd_state() == SEQ_STOPPING, $sformatf("state %0d at the strobe after RUN cleared, expected STOPPING",
                                                 bd_state()));

  // STOPPING until the last token in flight is read
  wait_state(SEQ_CONFIG, sb.timeout + 3 * cfg_ii, "stop after RUN cleared in DRAIN");
  config_at = cycle;
  wait (!i2c_request);
  repeat (8) @(negedge clk);
  sb.check(sb.pending.size() == 0, $sformatf("%0d frames still without packet in CONFIG", sb.pending.size()));
  sb.check(config_at > last_read && config_at <= acted + 2 * cfg_ii,
           $sformatf("CONFIG at cycle %0d, last token read at %0d, RUN cleared at %0d", config_at, last_read, acted));
  from = state_trail.size() - 1;
  while (from > 0 && state_trail[from] != SEQ_RUN) from--;
  sb.check(state_trail.size() == from + 4 && state_trail[from] == SEQ_RUN && state_trail[from+1] == SEQ_DRAIN &&
           state_trail[from+2] == SEQ_STOPPING && state_trail[from+3] == SEQ_CONFIG,
           $sformatf("%0d state changes after RUN, expected DRAIN, STOPPING, CONFIG", state_trail.size() - from - 1));
  for (int i = from; i < state_trail.size(); i++) $display("state %s", state_trail[i].name());

  // Registers
  host_read_byte(ADDR_STATUS, status);
  sb.check(status[STATUS_STATE_LSB+:STATUS_STATE_W] == SEQ_CONFIG && status[STATUS_INIT_DONE] && !status[STATUS_ALARM] &&
           !status[STATUS_REFUSED], $sformatf("STATUS %b after the stop", status));
  read_back_core_config(ctrl_signed, "after the stop");
  host_read_counter(ADDR_CNT_MISSING, value);
  sb.check(value == 0, $sformatf("MISSING %0d, expected 0", value));
  host_read_counter(ADDR_CNT_DROPPED, value);
  sb.check(value == 2, $sformatf("DROPPED %0d, expected 2 (off-phase strobe, strobe in STOPPING)", value));
  host_read_counter(ADDR_CNT_TAG_ERRORS, value);
  sb.check(value == 0, $sformatf("TAG_ERRORS %0d, expected 0", value));

  arm();
  u_fe.run(10);
  drain();
endtask

// RESET SYNCHRONIZER UPSETS
task automatic test_reset_sync_upset();
  int flops[$];
  int upsets;
  int frames;

  reset_sync_flops(flops);
  sb.check(flops.size() > 0, "no reset synchronizer flop in the flop list");
  if (flops.size() == 0) finish_test();
  frames = reset_sync_frames(flops);

  u_i2c.fast_bus();
  u_i2c.negedge_drive = 1;
  bring_up();
  fork
    u_fe.run(frames);
    upset_reset_sync(flops, 8, upsets);
  join
  check_counter(CNT_MISSING, 0, "MISSING");
  check_counter(CNT_DROPPED, 0, "DROPPED");
  check_counter(CNT_TAG_ERRORS, 0, "TAG_ERRORS");
  drain();
  sb.check(sb.accepted == frames, $sformatf("%0d frames accepted of %0d", sb.accepted, frames));
  check_core_config(ctrl_signed | 8'h01, cfg_ii, cfg_egress_periods, cfg_egress_step, cfg_link, "after the upsets");
  read_back_core_config(ctrl_signed | 8'h01, "after the upsets");
  $display("%0d reset synchronizer upsets in %0d frames", upsets, frames);

  // Reset still acts, with a frame in flight
  u_fe.start_at(slot(int'((cycle - armed_strobe) / cfg_ii) + 2));
  u_fe.run(4);
  hard_reset_timing("reset after the upsets");
  uplink_quiet = 1;
  sb.flush();
  u_up.flush();
  repeat (2) @(negedge clk);
  rst_n = 1;
  wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT after reset");
  uplink_quiet = 0;
  sb.check(quiet_violations == 0, $sformatf("%0d uplink words after reset", quiet_violations));
  load_configuration();
  arm();
  u_fe.run(20);
  drain();
endtask
// MEMORY COMMAND RESPONSE UPSETS
byte unsigned response_status_seen;

task automatic check_mem_answer(string what);
  host_fetch(ADDR_MEM_STATUS, 1, "MEM_STATUS");
  response_status_seen = u_i2c.data_buf[0];
  sb.check(response_status_seen[MEM_STATUS_FIELDS-1:0] == MEM_STATUS_ANSWER[MEM_STATUS_FIELDS-1:0],
           $sformatf("%s: MEM_STATUS %b, expected %b (done only)", what, response_status_seen[MEM_STATUS_FIELDS-1:0],
                     MEM_STATUS_ANSWER[MEM_STATUS_FIELDS-1:0]));
endtask

// A schedule word read or a weight word write at ADDR of RESPONSE_TILE, with one upset at
// OFFSET cycles from S of the command, or none for an offset beyond the window
task automatic response_command(bit write, int addr, int index, int bit_sel, int offset, string what);
  byte unsigned bytes[$];
  logic [WGT_DATA_W-1:0] data;
  longint acted;

  bytes = '{{write ? MEM_KIND_WGT : MEM_KIND_SCHED, 4'(RESPONSE_TILE)}, 8'(addr)};
  host_write(ADDR_MEM_TARGET, bytes, "memory target");
  if (write) begin
    for (int b = 0; b < WGT_DATA_W; b++) data[b] = 1'($urandom);
    bytes.delete();
    for (int k = 0; k < WGT_DATA_BYTES; k++) bytes.push_back(8'(data >> (8 * k)));
    host_write(ADDR_MEM_DATA_FIRST, bytes, "staging bytes");
  end

  timed_write(ADDR_MEM_CMD, 8'(1 << (write ? MEM_CMD_WRITE : MEM_CMD_READ)), acted);
  if (offset <= RESPONSE_OFFSET_LAST) begin
    wait_until(acted + offset);
    bd_flip_flop(index, bit_sel);
  end
  wait (!i2c_request);

  check_mem_answer(what);
  if (write) begin
    logic [MEM_W-1:0] expected = MEM_W'(secded_encode(256'(data), WGT_DATA_W));
    sb.check(bd_read_mem(RESPONSE_TILE, 1, addr) == expected,
             $sformatf("%s: weight word %0d holds %h, written %h", what, addr, bd_read_mem(RESPONSE_TILE, 1, addr),
                       expected));
    if (addr < STEPS) wgt_image[RESPONSE_TILE][addr] = expected;
  end else begin
    logic [MEM_W-1:0] code = image_word(RESPONSE_TILE, 0, addr);
    logic [SCHED_DATA_W-1:0] expected = code[SCHED_DATA_W-1:0];
    logic [STAGING_W-1:0] seen = '0;
    host_fetch(ADDR_MEM_DATA_FIRST, SCHED_DATA_BYTES, "staging bytes");
    for (int k = 0; k < SCHED_DATA_BYTES; k++) seen[8*k+:8] = u_i2c.data_buf[k];
    sb.check(seen == STAGING_W'(expected), $sformatf("%s: staging bytes %h, schedule word %0d holds %h", what,
                                                                seen, addr, expected));
  end
endtask

task automatic test_mem_response_upset();
  int flops[$];
  int commands = 0;

  u_i2c.fast_bus();
  u_i2c.negedge_drive = 1;
  apply_reset(4);
  wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT");
  load_configuration();
  response_flops(flops);
  sb.check(flops.size() > 0, "no done or refused response flop in the flop list");
  if (flops.size() == 0) finish_test();
  foreach (flops[i]) $display("response flop %s, %0d bit(s)", flop_name[flops[i]], flop_width[flops[i]]);

  foreach (flops[i])
    for (int b = 0; b < flop_width[flops[i]]; b++) begin
      string name = $sformatf("%s bit %0d", flop_name[flops[i]], b);

      // Command in flight
      for (int offset = RESPONSE_OFFSET_FIRST; offset <= RESPONSE_OFFSET_LAST; offset++) begin
        bit write = commands % 2 == 1;
        response_command(write, $urandom_range(0, MEM_DEPTH - 1), flops[i], b, offset,
                         $sformatf("%s %s, upset at S %0d", write ? "write" : "read", name, offset));
        commands++;
      end

      // No command in flight: the last answer stands and the next command is served
      repeat (RESPONSE_IDLE_GAP) @(negedge clk);
      bd_flip_flop(flops[i], b);
      repeat (RESPONSE_IDLE_GAP) @(negedge clk);
      check_mem_answer($sformatf("idle %s, last answer", name));
      response_command(0, $urandom_range(0, MEM_DEPTH - 1), flops[i], b, RESPONSE_OFFSET_LAST + 1,
                       $sformatf("read after idle %s", name));
      commands++;
    end
  sb.check(bd_state() == SEQ_CONFIG, $sformatf("state %0d after the memory commands, expected CONFIG", bd_state()));
  $display("%0d memory commands around %0d response flops", commands, flops.size());
endtask

// GOLDEN SLOT WITH TABLE ERRORS
task automatic golden_bench_setup();
endtask

task automatic golden_bench_drain();
  drain();
endtask

// DISPATCH
task automatic run_control_test(string name);
  case (name)
    "selftest_golden_ecc": test_selftest_golden_ecc();
    "selftest_golden_double": test_selftest_golden_double();
    "reset_cut_words": test_reset_cut_words();
    "drain_stop": test_drain_stop();
    "reset_sync_upset": test_reset_sync_upset();
    "mem_response_upset": test_mem_response_upset();
    default: $fatal(1, "FAIL: unknown test %s", name);
  endcase
endtask
