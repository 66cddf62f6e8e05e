module tb_raw_pipe;

  import rp_pkg::*;
  import rp_reg_pkg::*;

  localparam int SLOTS = 32;
  localparam int DERAND = 16;
  localparam int PACKET_WORDS = 42;
  localparam int CODE_BITS = 169;  // 160 data and 9 check bits of a stored row
  localparam int STORE_ROWS = 128;
  localparam int MAX_FRAMES = 4096;

  logic                    clk;
  logic                    rst_n;
  logic                    soft_reset;
  logic                    raw_valid;
  logic         [FE_W-1:0] raw_word;
  logic         [     1:0] raw_idx;
  logic                    dec_valid;
  logic                    dec_trigger;
  logic                    dec_pass;
  logic         [     7:0] dec_score;
  tag_t                    dec_tag;
  frame_flags_t            dec_flags;
  logic                    dec_bank;
  logic                    trig_valid;
  logic                    trig_bit;
  tag_t                    trig_tag;
  logic         [     7:0] trig_score;
  logic         [     4:0] trig_flags;
  logic         [    15:0] ro_data;
  logic                    ro_valid;
  logic                    ro_ready;
  logic                    ro_first;
  logic                    ro_last;
  logic                    reg_rd;
  reg_addr_t               reg_addr;
  reg_data_t               reg_rdata;
  logic                    reg_rhit;
  logic                    tmr_mismatch;

  rp_raw_pipe u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_soft_reset  (soft_reset),
      .i_raw_valid   (raw_valid),
      .i_raw_word    (raw_word),
      .i_raw_idx     (raw_idx),
      .i_dec_valid   (dec_valid),
      .i_dec_trigger (dec_trigger),
      .i_dec_pass    (dec_pass),
      .i_dec_score   (dec_score),
      .i_dec_tag     (dec_tag),
      .i_dec_flags   (dec_flags),
      .i_dec_bank    (dec_bank),
      .o_trig_valid  (trig_valid),
      .o_trig_bit    (trig_bit),
      .o_trig_tag    (trig_tag),
      .o_trig_score  (trig_score),
      .o_trig_flags  (trig_flags),
      .o_ro_data     (ro_data),
      .o_ro_valid    (ro_valid),
      .i_ro_ready    (ro_ready),
      .o_ro_first    (ro_first),
      .o_ro_last     (ro_last),
      .i_reg_rd      (reg_rd),
      .i_reg_addr    (reg_addr),
      .o_reg_rdata   (reg_rdata),
      .o_reg_rhit    (reg_rhit),
      .o_tmr_mismatch(tmr_mismatch)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // FRAMES
  // Every slot of the stimulus is a frame (raw words and a decision), a self-test slot (a
  // decision only) or a missing slot (nothing).
  typedef struct {
    int           arrival;
    bit           selftest;
    logic [639:0] data;
    logic         trigger;
    logic         pass;
    logic [7:0]   score;
    tag_t         tag;
    frame_flags_t flags;
    logic         bank;
    int           row_err[4];  // planted errors per stored row: 0, 1 or 2 bits
    int           hdr_err;
    bit           dropped;
  } frame_t;

  typedef struct {
    int cycle;
    int id;
    int k;
  } event_t;

  frame_t frames          [MAX_FRAMES];
  int     frame_count = 0;
  event_t raw_q           [         $];
  event_t dec_q           [         $];
  int     cycle = 0;
  int     errors = 0;
  int     ready_pct = 100;
  int     single_pct = 0;
  int     double_pct = 0;
  int     hdr_pct = 0;
  int     soft_at = -1;
  int     stray_pct = 0;  // raw words with no word 0 before them, between frames

  task automatic fail(input string what);
    errors++;
    if (errors <= 30) $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  function automatic int new_frame(input int arrival, input bit selftest, input int trig_pct);
    frame_t f;
    int     id = frame_count;
    f.arrival  = arrival;
    f.selftest = selftest;
    for (int w = 0; w < 20; w++) f.data[32*w+:32] = $urandom();
    f.tag            = tag_t'(id);
    f.flags          = '0;
    f.flags.invalid  = ($urandom_range(9) == 0);
    f.flags.ecc      = ($urandom_range(7) == 0);
    f.flags.tag_gap  = ($urandom_range(7) == 0);
    f.flags.selftest = selftest;
    f.bank           = 1'($urandom());
    f.score          = 8'($urandom());
    f.pass           = !selftest && ($urandom_range(99) < trig_pct + 10);
    f.trigger        = f.pass && !selftest && !f.flags.invalid && ($urandom_range(99) < trig_pct);
    for (int r = 0; r < 4; r++) begin
      int pick = $urandom_range(99);
      f.row_err[r] = (pick < double_pct) ? 2 : (pick < double_pct + single_pct) ? 1 : 0;
    end
    f.hdr_err  = ($urandom_range(99) < hdr_pct) ? 1 + $urandom_range(1) : 0;
    f.dropped  = 0;
    frames[id] = f;
    frame_count++;
    if (frame_count >= MAX_FRAMES) $fatal(1, "frame table full");
    return id;
  endfunction

  // One slot every ii cycles from start; each decision comes lat cycles after its slot.
  task automatic schedule(input int start, input int slots, input int ii, input int lat,
                          input int trig_pct, input bit frames_only = 0);
    for (int s = 0; s < slots; s++) begin
      int t = start + s * ii;
      int pick = frames_only ? 99 : $urandom_range(99);
      int id;
      if (pick < 5) continue;
      id = new_frame(t, pick < 10, trig_pct);
      if (!frames[id].selftest) begin
        for (int k = 0; k < 4; k++) raw_q.push_back('{t + k, id, k});
      end
      dec_q.push_back('{t + lat, id, 0});
    end
  endtask

  // STORE BACKDOOR
  function automatic logic [175:0] read_row(input int a);
    return {
      u_dut.u_store.g_bank[2].u_ram.mem_r[a],
      u_dut.u_store.g_bank[1].u_ram.mem_r[a],
      u_dut.u_store.g_bank[0].u_ram.mem_r[a]
    };
  endfunction

  task automatic write_row(input int a, input logic [175:0] row);
    u_dut.u_store.g_bank[0].u_ram.mem_r[a] = row[63:0];
    u_dut.u_store.g_bank[1].u_ram.mem_r[a] = row[127:64];
    u_dut.u_store.g_bank[2].u_ram.mem_r[a] = row[175:128];
  endtask

  function automatic bit store_holds(input int k, input logic [159:0] word);
    for (int a = k; a < STORE_ROWS; a += 4) begin
      if (read_row(a) [159:0] == word) return 1;
    end
    return 0;
  endfunction

  // The slot of a frame is found by its contents, so the test does not read the slot state.
  task automatic plant_errors(input int id);
    for (int k = 0; k < 4; k++) begin
      int found = -1;
      if (frames[id].row_err[k] == 0) continue;
      for (int a = k; a < STORE_ROWS; a += 4) begin
        if (read_row(a) [159:0] == frames[id].data[160*k+:160]) found = a;
      end
      if (found < 0) begin
        fail($sformatf("tag %0d row %0d not found in the store", frames[id].tag, k));
      end else begin
        logic [175:0] row = read_row(found);
        int b0 = $urandom_range(CODE_BITS - 1);
        int b1 = (b0 + 1 + $urandom_range(CODE_BITS - 2)) % CODE_BITS;
        row[b0] = ~row[b0];
        if (frames[id].row_err[k] == 2) row[b1] = ~row[b1];
        write_row(found, row);
      end
    end
  endtask

  // The header bits (bank, tag, tag gap, ECC alarm) wait in the derandomizer with five check
  // bits.
  task automatic plant_header_error(input int id);
    logic [10:0] hdr = {
      frames[id].bank, frames[id].tag, frames[id].flags.tag_gap, frames[id].flags.ecc
    };
    int b0 = $urandom_range(15);
    int b1 = (b0 + 1 + $urandom_range(14)) % 16;
    for (int e = 0; e < DERAND; e++) begin
      if (u_dut.hdr_r[e][10:0] == hdr) begin
        u_dut.hdr_r[e][b0] = ~u_dut.hdr_r[e][b0];
        if (frames[id].hdr_err == 2) u_dut.hdr_r[e][b1] = ~u_dut.hdr_r[e][b1];
      end
    end
  endtask

  // MODEL
  // Store and derandomizer occupancy follow the rules of the specification, advanced by the
  // decisions driven here and by the packet boundaries seen on the readout port.
  typedef struct {
    int id;
    bit stored;
  } record_t;

  typedef struct {
    int         cycle;
    logic       trigger;
    tag_t       tag;
    logic [7:0] score;
    logic [4:0] flags;
  } trig_t;

  // A raw word is written into the store in the cycle after it arrives, so its row holds it
  // from the second negative edge after the arrival and not at the first.
  typedef struct {
    int           cycle;
    int           k;
    logic [159:0] word;
    bit           present;
  } store_check_t;

  store_check_t   store_checks            [$];
  bit             open_stored = 0;  // words 1 to 3 of the open frame are written
  int             words_written = 0;
  record_t        records                 [$];
  int             hdr_plant_q             [$];
  int             queued_at               [$];
  bit             queued_idle             [$];
  int             min_header_delay = 1000;
  int             derand                  [$];
  trig_t          trig_exp                [$];
  int             used = 0;
  int             cur_id = -1;
  int             cur_word = 0;
  int             cnt_triggers = 0;
  int             cnt_passed = 0;
  int             cnt_overflow = 0;
  int             cnt_corrected = 0;
  int             cnt_uncorrected = 0;
  int             packets = 0;
  int             bank_headers[2] = '{0, 0};
  int             overflows_slot = 0;
  int             overflows_derand = 0;
  int             decisions_seen = 0;
  logic           in_reset = 1'b0;
  int             packets_ce = 0;
  int             packets_ue = 0;
  logic           prev_valid = 1'b0;
  logic           prev_ready = 1'b0;
  logic           prev_soft = 1'b0;
  logic    [15:0] prev_data;
  logic           prev_first;
  logic           prev_last;

  // Bit 5 is the bank of the frame.
  function automatic logic [15:0] header_word(input int id);
    return {
      frames[id].tag,
      2'b00,
      frames[id].bank,
      2'b00,
      frames[id].flags.tag_gap,
      frames[id].flags.ecc,
      1'b0
    };
  endfunction

  function automatic bit any_err(input int id, input int kind);
    bit seen = (frames[id].hdr_err == kind);
    for (int r = 0; r < 4; r++) seen |= (frames[id].row_err[r] == kind);
    return seen;
  endfunction

  task automatic check_word(input logic [15:0] data, input logic first, input logic last);
    if (cur_id < 0) begin
      fail($sformatf("readout word %h outside a packet", data));
      return;
    end
    if (first !== (cur_word == 0) || last !== (cur_word == PACKET_WORDS - 1)) begin
      fail($sformatf(
           "tag %0d word %0d: first %0b last %0b", frames[cur_id].tag, cur_word, first, last));
    end
    if (cur_word == 0) begin
      if (frames[cur_id].hdr_err != 2 && data !== header_word(cur_id)) begin
        fail($sformatf("header %h, expected %h", data, header_word(cur_id)));
      end
      if (frames[cur_id].hdr_err != 2 && data === header_word(cur_id)) begin
        bank_headers[frames[cur_id].bank]++;
      end
    end else if (cur_word == PACKET_WORDS - 1) begin
      logic [15:0] trailer = {14'b0, any_err(cur_id, 2), any_err(cur_id, 1)};
      if (data !== trailer) begin
        fail($sformatf("tag %0d trailer %h, expected %h", frames[cur_id].tag, data, trailer));
      end
      cnt_corrected += any_err(cur_id, 1);
      cnt_uncorrected += any_err(cur_id, 2);
      packets_ce += any_err(cur_id, 1);
      packets_ue += any_err(cur_id, 2);
      packets++;
    end else begin
      int n = cur_word - 1;
      if (frames[cur_id].row_err[n/10] != 2 && data !== frames[cur_id].data[16*n+:16]) begin
        fail($sformatf(
             "tag %0d word %0d: %h, expected %h",
             frames[cur_id].tag,
             n,
             data,
             frames[cur_id].data[16*n+:16]
             ));
      end
    end
    cur_word++;
    if (cur_word == PACKET_WORDS) cur_id = -1;
  endtask

  task automatic model_clear();
    records.delete();
    derand.delete();
    queued_at.delete();
    queued_idle.delete();
    used     = 0;
    cur_id   = -1;
    cur_word = 0;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      if (in_reset && (trig_valid || ro_valid)) fail("output valid in reset");
      in_reset = 1'b1;
      model_clear();
      trig_exp.delete();
      store_checks.delete();
      open_stored = 0;
      prev_valid = 1'b0;
    end else begin
      logic held;
      in_reset = 1'b0;
      held = prev_valid && !prev_ready && !prev_soft;

      // The header entry is written at the end of its decision cycle, so it is hit a cycle later.
      while (hdr_plant_q.size() > 0) plant_header_error(hdr_plant_q.pop_front());

      // readout: hold, packet boundaries, transfers
      if (held && (!ro_valid || ro_data !== prev_data || ro_first !== prev_first ||
                   ro_last !== prev_last)) begin
        fail("readout word changed before it was taken");
      end
      if (ro_valid && !held && ro_first) begin
        if (derand.size() == 0) begin
          fail("header with nothing queued");
        end else begin
          int since;
          cur_id = derand.pop_front();
          since  = cycle - queued_at.pop_front() - 1;
          if (queued_idle.pop_front() && (since < 3 || since > 7)) begin
            fail($sformatf(
                 "header of tag %0d %0d cycles after its trigger output", frames[cur_id].tag, since
                 ));
          end
          if (since < min_header_delay) min_header_delay = since;
        end
        cur_word = 0;
      end

      // A packet leaves without gaps, and a frame queued for a while is never kept waiting.
      if (!ro_valid && cur_id >= 0) fail("gap inside a packet");
      if (!ro_valid && cur_id < 0 && queued_at.size() > 0 && cycle - queued_at[0] > 8) begin
        fail($sformatf(
             "readout idle with tag %0d queued since cycle %0d", frames[derand[0]].tag, queued_at[0]
             ));
      end
      if (ro_valid && !held && ro_last) used--;
      if (ro_valid && ro_ready) check_word(ro_data, ro_first, ro_last);

      // arrival
      if (raw_valid && raw_idx == 2'd0) begin
        record_t r;
        r.id     = raw_q_id;
        r.stored = (used < SLOTS);
        if (r.stored) used++;
        else overflows_slot++;
        records.push_back(r);
      end

      // store write
      while (store_checks.size() > 0 && store_checks[0].cycle == cycle) begin
        store_check_t c;
        c = store_checks.pop_front();
        if (store_holds(c.k, c.word) != c.present) begin
          fail($sformatf("raw word %0d %s in the store", c.k, c.present ? "missing" : "already"));
        end
      end
      if (raw_valid) begin
        bit written;
        if (soft_reset) written = 0;
        else if (raw_idx == 2'd0) written = records[$].stored;
        else written = open_stored;
        if (soft_reset || raw_idx == 2'd3) open_stored = 0;
        else if (raw_idx == 2'd0) open_stored = written;
        if (written) store_checks.push_back('{cycle + 1, int'(raw_idx), raw_word, 0});
        store_checks.push_back('{cycle + 2, int'(raw_idx), raw_word, written});
        words_written += int'(written);
      end

      // trigger output of the decision of the cycle before
      if (trig_exp.size() > 0 && trig_exp[0].cycle == cycle) begin
        trig_t t;
        t = trig_exp.pop_front();
        if (!trig_valid) fail($sformatf("trigger output for tag %0d missing", t.tag));
        else if (trig_bit !== t.trigger || trig_tag !== t.tag || trig_score !== t.score ||
                 trig_flags !== t.flags) begin
          fail($sformatf(
               "tag %0d: bit %0b score %0d flags %b, expected tag %0d %0b %0d %b",
               trig_tag,
               trig_bit,
               trig_score,
               trig_flags,
               t.tag,
               t.trigger,
               t.score,
               t.flags
               ));
        end
      end else if (trig_valid) begin
        fail($sformatf("unexpected trigger output for tag %0d", trig_tag));
      end

      // decision
      if (dec_valid && !soft_reset) begin
        int    id;
        trig_t t;
        logic  overflow;
        id       = dec_q_id;
        overflow = 1'b0;
        decisions_seen++;
        if (!frames[id].selftest) begin
          record_t r;
          bit      queue;
          if (records.size() == 0) begin
            fail($sformatf("decision for tag %0d without a frame", frames[id].tag));
            r = '{id, 0};
          end else begin
            r = records.pop_front();
          end
          if (r.id != id) fail($sformatf("record of frame %0d met decision %0d", r.id, id));
          queue    = r.stored && frames[id].trigger && derand.size() < DERAND;
          overflow = !queue && (!r.stored || frames[id].trigger);
          if (r.stored && frames[id].trigger && !queue) overflows_derand++;
          if (queue) begin
            queued_idle.push_back(derand.size() == 0 && cur_id < 0 && !ro_valid);
            derand.push_back(id);
            queued_at.push_back(cycle);
            plant_errors(id);
            if (frames[id].hdr_err != 0) hdr_plant_q.push_back(id);
          end else if (r.stored) begin
            used--;
          end
          cnt_passed += frames[id].pass;
          cnt_overflow += overflow;
        end
        cnt_triggers += frames[id].trigger;
        t.cycle   = cycle + 1;
        t.trigger = frames[id].trigger;
        t.tag     = frames[id].tag;
        t.score   = frames[id].score;
        t.flags   = {overflow, frames[id].flags};
        trig_exp.push_back(t);
      end

      if (soft_reset) model_clear();
      if (tmr_mismatch) fail("copies disagree without an upset");

      prev_valid = ro_valid;
      prev_ready = ro_ready;
      prev_soft  = soft_reset;
      prev_data  = ro_data;
      prev_first = ro_first;
      prev_last  = ro_last;
    end
  end

  // DRIVERS
  int raw_q_id = 0;
  int dec_q_id = 0;

  task automatic tick();
    @(posedge clk);
    #1;
    cycle++;
    raw_valid   = 1'b0;
    raw_word    = {5{$urandom()}};
    raw_idx     = 2'($urandom());
    dec_valid   = 1'b0;
    dec_trigger = 1'($urandom());
    dec_pass    = 1'($urandom());
    dec_score   = 8'($urandom());
    dec_tag     = tag_t'($urandom());
    dec_flags   = frame_flags_t'($urandom());
    dec_bank    = 1'($urandom());
    reg_rd      = 1'b0;
    reg_addr    = reg_addr_t'($urandom());
    ro_ready    = ($urandom_range(99) < ready_pct);
    soft_reset  = (cycle == soft_at);

    // A soft reset loses every frame scheduled so far, as the core loses the frames in flight.
    if (soft_reset) begin
      for (int i = 0; i < frame_count; i++) frames[i].dropped = 1;
    end
    while (raw_q.size() > 0 && (raw_q[0].cycle < cycle || frames[raw_q[0].id].dropped)) begin
      void'(raw_q.pop_front());
    end
    while (dec_q.size() > 0 && (dec_q[0].cycle < cycle ||
                                (frames[dec_q[0].id].dropped && dec_q[0].cycle > cycle))) begin
      void'(dec_q.pop_front());
    end

    if (raw_q.size() > 0 && raw_q[0].cycle == cycle) begin
      event_t e = raw_q.pop_front();
      raw_valid = 1'b1;
      raw_idx   = 2'(e.k);
      raw_word  = frames[e.id].data[160*e.k+:160];
      raw_q_id  = e.id;
    end else if ($urandom_range(99) < stray_pct) begin
      raw_valid = 1'b1;
      raw_idx   = 2'($urandom_range(1, 3));
    end
    if (dec_q.size() > 0 && dec_q[0].cycle == cycle) begin
      event_t e = dec_q.pop_front();
      frame_t f = frames[e.id];
      dec_valid   = 1'b1;
      dec_trigger = f.trigger;
      dec_pass    = f.pass;
      dec_score   = f.score;
      dec_tag     = f.tag;
      dec_flags   = f.flags;
      dec_bank    = f.bank;
      dec_q_id    = e.id;
    end
  endtask

  task automatic run_until_idle();
    int limit = cycle + 200000;
    while ((raw_q.size() > 0 || dec_q.size() > 0 || derand.size() > 0 || cur_id >= 0 ||
            trig_exp.size() > 0) && cycle < limit) begin
      tick();
    end
    repeat (4) tick();
    if (cycle >= limit) fail("traffic did not drain");
  endtask

  // REGISTER READS
  // The pipe answers from a read register in the cycle after the read strobe, so the answer
  // is taken after the next clock edge.
  task automatic read_reg(input reg_addr_t addr, output reg_data_t data, output logic hit);
    tick();
    reg_rd   = 1'b1;
    reg_addr = addr;
    tick();
    data = reg_rdata;
    hit  = reg_rhit;
  endtask

  task automatic check_counter(input reg_addr_t addr, input int expected, input string name);
    reg_data_t lo;
    reg_data_t hi;
    logic      hit;
    read_reg(addr, lo, hit);
    read_reg(addr + 1, hi, hit);
    if (!hit || {hi, lo} !== 16'(expected)) begin
      fail($sformatf("%s reads %0d, expected %0d", name, {hi, lo}, expected));
    end
  endtask

  // Addresses of the scorer and of the core must not be claimed
  task automatic check_foreign_addresses();
    reg_data_t data;
    logic      hit;
    reg_addr_t foreign[5] = '{
        ADDR_SCORE_MEAN_FIRST, ADDR_THRESHOLD, ADDR_PRESCALE, ADDR_CNT_RAW_UNCORRECTED + 2, ADDR_ID
    };
    foreach (foreign[k]) begin
      read_reg(foreign[k], data, hit);
      if (hit) fail($sformatf("address %h claimed by the raw pipe", foreign[k]));
    end
  endtask

  task automatic check_counters();
    check_foreign_addresses();
    check_counter(ADDR_CNT_TRIGGERS, cnt_triggers, "CNT_TRIGGERS");
    check_counter(ADDR_CNT_PASSED, cnt_passed, "CNT_PASSED");
    check_counter(ADDR_CNT_OVERFLOW, cnt_overflow, "CNT_OVERFLOW");
    check_counter(ADDR_CNT_RAW_CORRECTED, cnt_corrected, "CNT_RAW_CORRECTED");
    check_counter(ADDR_CNT_RAW_UNCORRECTED, cnt_uncorrected, "CNT_RAW_UNCORRECTED");
  endtask

  task automatic check_status(input int occupancy, input logic busy);
    reg_data_t data;
    logic      hit;
    read_reg(ADDR_RAW_STATUS, data, hit);
    if (!hit || data !== {2'b00, busy, 5'(occupancy)}) begin
      fail($sformatf("RAW_STATUS %h, expected occupancy %0d busy %0b", data, occupancy, busy));
    end
  endtask

  task automatic reset_counters();
    cnt_triggers    = 0;
    cnt_passed      = 0;
    cnt_overflow    = 0;
    cnt_corrected   = 0;
    cnt_uncorrected = 0;
  endtask

  // STIMULUS
  initial begin
    reg_data_t data;
    logic      hit;
    int        low_count;
    void'($urandom(32'd7157));
    rst_n      = 1'b0;
    soft_reset = 1'b0;
    raw_valid  = 1'b0;
    raw_word   = '0;
    raw_idx    = '0;
    dec_valid  = 1'b0;
    ro_ready   = 1'b1;
    reg_rd     = 1'b0;
    reg_addr   = '0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // a frame and a register read in the first cycle after reset
    schedule(cycle, 1, 16, 30, 100, 1);
    frames[0].flags.invalid = 1'b0;
    frames[0].trigger = 1'b1;
    raw_valid = 1'b1;
    raw_idx = 2'd0;
    raw_word = frames[raw_q[0].id].data[159:0];
    raw_q_id = raw_q[0].id;
    void'(raw_q.pop_front());
    reg_addr = ADDR_RAW_STATUS;
    tick();
    if (!reg_rhit || reg_rdata !== 8'h00) fail("RAW_STATUS in the first cycle after reset");
    run_until_idle();

    // random traffic with readout backpressure and planted store errors
    single_pct = 10;
    double_pct = 5;
    hdr_pct    = 5;
    for (int p = 0; p < 12; p++) begin
      int ii;
      int lat;
      ii = (p % 3 == 0) ? 16 : $urandom_range(16, 40);
      lat = $urandom_range(10, 150);
      ready_pct = (p % 4 == 0) ? 100 : (p % 4 == 1) ? 60 : (p % 4 == 2) ? 25 : 90;
      schedule(cycle + 5, 40, ii, lat, $urandom_range(20, 90));
      run_until_idle();
    end
    check_counters();
    check_status(0, 1'b0);

    // Stray raw words between frames are not written. The front end never sends them, which
    // the pipe asserts, so assertions are off for this phase.
    $assertoff;
    stray_pct = 10;
    schedule(cycle + 5, 40, 20, 60, 90);
    run_until_idle();
    stray_pct = 0;
    repeat (2) tick();
    $asserton;
    check_counters();

    // derandomizer full at II 16 with nine frames awaiting decision and the readout held off
    ready_pct = 0;
    schedule(cycle + 5, 60, 16, 138, 90);
    repeat (60 * 16) tick();
    check_status(derand.size(), 1'b1);
    if (derand.size() != DERAND) fail($sformatf("derandomizer holds %0d", derand.size()));
    ready_pct = 50;
    run_until_idle();

    // no free slot: fifteen frames awaiting decision with a full derandomizer
    ready_pct = 0;
    schedule(cycle + 5, 20, 16, 250, 100, 1);
    schedule(cycle + 5 + 20 * 16, 150, 16, 250, 50, 1);
    repeat (170 * 16) tick();
    ready_pct = 100;
    run_until_idle();
    if (overflows_slot == 0 || overflows_derand == 0) begin
      fail($sformatf(
           "overflow not reached: %0d on arrival, %0d on queueing", overflows_slot, overflows_derand
           ));
    end
    check_counters();

    // soft reset at random points, often inside a packet; the next packet must be whole
    for (int n = 0; n < 12; n++) begin
      int start;
      start = cycle + 5;
      ready_pct = (n % 2 == 0) ? 100 : 40;
      schedule(start, 12, 16, 40, 80);
      soft_at = start + 60 + $urandom_range(120);
      while (cycle < soft_at) tick();
      schedule(soft_at + 1, 6, 16, 40, 80);
      run_until_idle();
    end
    check_counters();
    check_status(0, 1'b0);

    // hard reset in traffic, then traffic again
    ready_pct = 70;
    schedule(cycle + 5, 20, 16, 60, 80);
    repeat (150 + $urandom_range(50)) tick();
    #1 rst_n = 1'b0;
    raw_q.delete();
    dec_q.delete();
    reset_counters();
    repeat (3) tick();
    #1 rst_n = 1'b1;
    schedule(cycle + 1, 30, 20, 80, 70);
    run_until_idle();
    check_counters();

    // atomic read: the high byte read later belongs to the low byte read before
    read_reg(ADDR_CNT_TRIGGERS, data, hit);
    low_count = cnt_triggers;
    ready_pct = 100;
    single_pct = 0;
    double_pct = 0;
    hdr_pct = 0;
    while ((cnt_triggers >> 8) == (low_count >> 8)) begin
      schedule(cycle + 5, 20, 16, 30, 100);
      run_until_idle();
    end
    read_reg(ADDR_CNT_TRIGGERS + 1, data, hit);
    if (data !== 8'(low_count >> 8))
      fail($sformatf("high byte %h after low read of %0d", data, low_count));
    check_counters();

    $display("%0d frames, %0d decisions, %0d packets, %0d overflows on arrival, %0d on queueing",
             frame_count, decisions_seen, packets, overflows_slot, overflows_derand);
    $display("%0d packets with a corrected error, %0d with an uncorrectable one", packets_ce,
             packets_ue);
    $display("%0d raw words written", words_written);
    $display("%0d good headers of bank 0, %0d of bank 1", bank_headers[0], bank_headers[1]);
    if (packets < 300 || packets_ce < 20 || packets_ue < 10 || overflows_slot == 0 ||
        bank_headers[0] < 100 || bank_headers[1] < 100) begin
      fail("weak coverage");
    end
    if (errors == 0) begin
      $display("PASS tb_raw_pipe");
      $finish;
    end else begin
      $display("FAIL tb_raw_pipe: %0d errors", errors);
      $fatal(1, "tb_raw_pipe failed");
    end
  end

endmodule
