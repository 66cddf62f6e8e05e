// Testbench of the shared scrub pointer with the sequencer and a 4x4 array of idle tiles.
module tb_maint;

  // Monitors update their counts in place at the clock edge, and helpers take int arguments.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  import rp_pkg::*;
  import rp_sched_pkg::*;

  localparam int II = 16;
  localparam int PASS_PERIODS = 4 * MEM_DEPTH;  // scrub pass bound while running
  localparam int WORDS = 2 * MEM_DEPTH;  // scrub addresses, memory in the LSB
  localparam int SCHED_CODE_W = SCHED_DATA_W + SCHED_ECC_W;
  localparam int STOPPED_SLOT = 32;

  // DUT
  logic                   clk;
  logic                   rst_n;
  cfg_t                   cfg;
  bank_cfg_t [1:0]        bank_cfg;
  logic                   accept;
  seq_state_e             state;
  logic                   expect_strobe;
  tmr_bit_t               sync_start;
  tmr_bit_t               sync_stop;
  tmr_bit_t               sync_period;
  maint_t     [      2:0] sync_maint;
  mem_addr_t  [      2:0] sync_base;
  tmr_bit_t               maint_armed;
  tmr_bit_t               mem_req;
  mem_cmd_t   [      2:0] mem_cmd;
  logic       [MEM_W-1:0] mem_wdata;
  logic                   alarm;
  logic                   mem_done;
  logic                   mem_refused;
  logic                   exec_ce;
  logic                   scrub_ce;
  logic                   scrub_ue;
  logic                   stuck;
  logic                   lockstep_err;
  logic                   array_mismatch;
  logic                   seq_mismatch;
  logic                   running;

  /* verilator lint_off PINCONNECTEMPTY */
  rp_sequencer u_seq (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_soft_reset  (1'b0),
      .i_cfg         (cfg),
      .i_bank_cfg    (bank_cfg),
      .i_bank        (1'b0),
      .i_base        ('0),
      .i_bank_fits   (1'b1),
      .i_reg_wr      (1'b0),
      .i_strobe      (accept),
      .i_accept      (1'b0),
      .i_tag         ('0),
      .i_tag_gap     (1'b0),
      .i_selftest    (1'b0),
      .i_inframe     (1'b0),
      .i_alarm       (alarm),
      .i_mem_req     (mem_req),
      .i_maint_armed (maint_armed),
      .o_state       (state),
      .o_expect      (expect_strobe),
      .o_period_start(),
      .o_start       (),
      .o_tiles_stop  (),
      .o_scrub_advance(),
      .o_sync_start  (sync_start),
      .o_sync_stop   (sync_stop),
      .o_sync_period (sync_period),
      .o_sync_maint  (sync_maint),
      .o_sync_base   (sync_base),
      .o_eg_cap      (),
      .o_tok_rd      (),
      .o_token       (),
      .o_mem_allow   (),
      .o_tmr_mismatch(seq_mismatch)
  );

  rp_array u_array (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_edge_valid  ('0),
      .i_edge_data   ('0),
      .o_egress_valid(),
      .o_egress_data (),
      .i_sync_start  (sync_start),
      .i_sync_stop   (sync_stop),
      .i_sync_period (sync_period),
      .i_sync_maint  (sync_maint),
      .i_sync_base   (sync_base),
      .i_ii          (cfg.ii),
      .i_mem_cmd     (mem_cmd),
      .i_mem_wdata   (mem_wdata),
      .o_mem_done    (mem_done),
      .o_mem_refused (mem_refused),
      .o_mem_rdata   (),
      .o_mem_ce      (),
      .o_mem_ue      (),
      .o_alarm       (alarm),
      .o_exec_ce     (exec_ce),
      .o_scrub_ce    (scrub_ce),
      .o_scrub_ue    (scrub_ue),
      .o_scrub_ue_addr(),
      .o_scrub_ue_mem(),
      .o_scrub_ue_tile(),
      .o_stuck       (stuck),
      .o_lockstep_err(lockstep_err),
      .o_maint_armed (maint_armed),
      .o_mem_req     (mem_req),
      .o_tmr_mismatch(array_mismatch),
      .o_running     (running)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors;
  int cyc;

  task automatic fail(input string what);
    errors++;
    if (errors <= 40) $display("FAIL cycle %0d: %s", cyc, what);
  endtask

  // REFERENCE CODE
  // Data bit i sits at the i-th integer from 3 up that is not a power of two.
  function automatic logic [63:0] encode(input logic [63:0] data, input int data_bits);
    logic [6:0] check;
    int pos;
    check = '0;
    pos   = 2;
    for (int i = 0; i < data_bits; i++) begin
      pos++;
      while ((pos & (pos - 1)) == 0) pos++;
      for (int j = 0; j < 6; j++) if (((pos >> j) & 1) == 1) check[j] ^= data[i];
    end
    data = data & ((64'd1 << data_bits) - 64'd1);
    check[6] = ^{check[5:0], data};
    return data | (64'(check) << data_bits);
  endfunction

  // MEMORY BACKDOOR
  // Every word holds the zero codeword unless a test gives it another one in gold.
  logic [63:0] gold[TILES][WORDS];
  logic [TILES-1:0][MEM_DEPTH-1:0][1:0][63:0] mem_view;
  int flip_tile;
  int flip_word;
  int flip_bit;
  event flip_event;

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      for (genvar a = 0; a < MEM_DEPTH; a++) begin : g_addr
        assign mem_view[r*COLS+c][a][0] = u_array.g_row[r].g_col[c].u_tile.u_mem.u_sched_ram.mem_r[a];
        assign mem_view[r*COLS+c][a][1] = u_array.g_row[r].g_col[c].u_tile.u_mem.u_wgt_ram.mem_r[a];
      end
      always @(flip_event) begin
        if (flip_tile == r * COLS + c) begin
          if (flip_word[0])
            u_array.g_row[r].g_col[c].u_tile.u_mem.u_wgt_ram.mem_r[flip_word/2][flip_bit] ^= 1'b1;
          else
            u_array.g_row[r].g_col[c].u_tile.u_mem.u_sched_ram.mem_r[flip_word/2][flip_bit] ^= 1'b1;
        end
      end
    end
  end

  function automatic logic [63:0] word_of(input int tile, input int word);
    return mem_view[tile][word/2][word%2];
  endfunction

  task automatic flip(input int tile, input int word, input int bit_idx);
    flip_tile = tile;
    flip_word = word;
    flip_bit  = bit_idx;
    ->flip_event;
    #0;
  endtask

  function automatic int dirty_words(input int skip_tile, input int skip_word);
    int n;
    n = 0;
    for (int t = 0; t < TILES; t++) begin
      for (int w = 0; w < WORDS; w++) begin
        if (!(t == skip_tile && w == skip_word) && word_of(t, w) != gold[t][w]) n++;
      end
    end
    return n;
  endfunction

  // MONITORS
  // Every tile's scrub reads are taken from the stage after its SRAM, and the slots from the
  // sequencer output, so coverage and rewrites are seen where they happen.
  bit seen[TILES][WORDS];
  int fix_cycle[TILES];
  int n_fix;
  int n_scrub_ce;
  int n_stuck;
  int n_slots;
  int n_held;
  int n_zero;
  int last_slot_addr;
  int last_slot_cycle;
  maint_t sent;

  for (genvar r = 0; r < ROWS; r++) begin : g_mon_row
    for (genvar c = 0; c < COLS; c++) begin : g_mon_col
      always @(posedge clk) begin
        if (rst_n && u_array.g_row[r].g_col[c].u_tile.u_mem.stage_q.scrub) begin
          seen[r*COLS+c][{
            u_array.g_row[r].g_col[c].u_tile.u_mem.stage_q.addr,
            u_array.g_row[r].g_col[c].u_tile.u_mem.stage_q.mem
          }] = 1;
        end
        if (rst_n && u_array.g_row[r].g_col[c].u_tile.u_mem.stage_q.fix) begin
          fix_cycle[r*COLS+c] = cyc;
          n_fix++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      sent = sync_maint[0];
      if (sync_maint[1] != sent || sync_maint[2] != sent) fail("maintenance sync copies differ");
      if (sent.slot && sent.zero) begin
        if (int'(sent.addr) != 2 * n_zero)
          fail($sformatf("zeroing slot %0d at address %0d", n_zero, sent.addr));
        n_zero++;
      end
      if (sent.slot && !sent.zero) begin
        n_slots++;
        if (int'(sent.addr) == last_slot_addr) n_held++;
        last_slot_addr  = int'(sent.addr);
        last_slot_cycle = cyc;
      end
      n_scrub_ce += int'(scrub_ce);
      n_stuck += int'(stuck);
      if (lockstep_err) fail("lockstep error");
      if (array_mismatch || seq_mismatch) fail("TMR mismatch without an upset");
      if (scrub_ue || alarm) fail("uncorrectable error without a double error");
    end
    cyc++;
  end

  task automatic clear_seen();
    foreach (seen[t, w]) seen[t][w] = 0;
  endtask

  function automatic int unseen();
    int n;
    n = 0;
    foreach (seen[t, w]) n += int'(!seen[t][w]);
    return n;
  endfunction

  // A stuck cell is forced back to its stuck value before every read edge.
  bit stuck_on;
  int stuck_tile;
  int stuck_word;
  int stuck_bit;

  always @(negedge clk) begin
    if (stuck_on && word_of(
            stuck_tile, stuck_word
        ) [stuck_bit] == gold[stuck_tile][stuck_word][stuck_bit])
      flip(stuck_tile, stuck_word, stuck_bit);
  end

  // STIMULUS HELPERS
  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_state(input seq_state_e s, input int limit);
    int t;
    t = cyc + limit;
    while (state != s && cyc < t) @(negedge clk);
    if (state != s) fail($sformatf("state %s not reached", s.name()));
  endtask

  // The next stopped slot to leave the sequencer, from the last one seen
  task automatic wait_slot_out();
    int count;
    count = n_slots;
    while (n_slots == count) @(negedge clk);
  endtask

  task automatic start_run(input int delay);
    cfg.run_req = 1'b1;
    wait_state(SEQ_ARMED, 10);
    cycles(delay);
    accept = 1'b1;
    @(negedge clk);
    accept = 1'b0;
  endtask

  task automatic stop_run();
    @(negedge clk);
    cfg.run_req = 1'b0;
    wait_state(SEQ_CONFIG, 4 * II);
  endtask

  task automatic periods(input int n);
    cycles(n * II);
  endtask

  task automatic write_word(input int tile, input int word, input logic [63:0] code);
    mem_cmd_t c;
    c.req = 1'b1;
    c.we = 1'b1;
    c.mem = word[0];
    c.tile = TILE_ID_W'(tile);
    c.addr = MEM_ADDR_W'(word / 2);
    mem_cmd = {c, c, c};
    mem_wdata = code;
    gold[tile][word] = code;
    @(negedge clk);
    mem_cmd = '0;
    cycles(3);
  endtask

  // TESTS
  task automatic test_zeroing();
    cycles(2);
    wait_state(SEQ_CONFIG, MEM_DEPTH + 16);
    cycles(4);
    if (dirty_words(-1, -1) != 0) fail("memories not zeroed");
    if (n_zero != MEM_DEPTH) fail($sformatf("%0d zeroing slots, expected %0d", n_zero, MEM_DEPTH));
    $display("test zeroing: CONFIG at cycle %0d", cyc);
  endtask

  // Several tiles find an error on an execution read in the same period. Each rewrite waits
  // one period, all of them fall in the same reserved step, and the address of that slot is
  // sent again in the next one.
  task automatic test_same_period();
    int tiles[4] = '{0, 5, 10, 15};
    int held_before;
    int slot_cycle;
    start_run(3);
    periods(3);
    wait (last_slot_cycle == cyc - 1);
    @(negedge clk);
    // The slot just sent is in the tiles now, so the errors are read in the next period. Its
    // rewrite slot is two slots later. A tile makes the access in the cycle the sync is at its
    // input, so the rewrite shows in the SRAM stage in the next cycle.
    slot_cycle = last_slot_cycle;
    foreach (tiles[i]) flip(tiles[i], 2 * (3 + i), 5 + i);
    foreach (fix_cycle[t]) fix_cycle[t] = -1;
    held_before = n_held;
    periods(3);
    foreach (tiles[i]) begin
      if (fix_cycle[tiles[i]] != slot_cycle + 1 + 2 * II)
        fail($sformatf(
             "tile %0d rewrote in cycle %0d, expected %0d",
             tiles[i],
             fix_cycle[tiles[i]],
             slot_cycle + 1 + 2 * II
             ));
    end
    if (n_held - held_before != 1)
      fail($sformatf("%0d held slots, expected 1", n_held - held_before));
    if (dirty_words(-1, -1) != 0) fail("words not repaired");
    $display("test rewrites in one period: tiles 0, 5, 10 and 15 rewrote in cycle %0d",
             fix_cycle[0]);
  endtask

  // Errors keep arriving in several tiles, one with a stuck bit in an executed word. Every tile
  // must still scrub every address within the pass bound.
  task automatic test_pass_bound();
    int slots_before;
    int held_before;
    int fix_before;
    int window;
    stuck_tile = 9;
    stuck_word = 2 * 6;
    stuck_bit  = 11;
    stuck_on   = 1;
    clear_seen();
    slots_before = n_slots;
    held_before = n_held;
    fix_before = n_fix;
    window = 0;
    while (window < PASS_PERIODS && unseen() != 0) begin
      if (window % 8 == 0) begin
        for (int i = 0; i < 3; i++) begin
          int t;
          int w;
          t = (window / 8 * 3 + i * 5) % TILES;
          w = $urandom_range(0, WORDS - 1);
          if (t != stuck_tile && word_of(t, w) == gold[t][w])
            flip(t, w, $urandom_range(
                 0, (w % 2 == 1) ? WGT_DATA_W + WGT_ECC_W - 1 : SCHED_CODE_W - 1));
        end
      end
      periods(1);
      window++;
    end
    if (unseen() != 0)
      fail($sformatf("%0d tile addresses not scrubbed in %0d periods", unseen(), PASS_PERIODS));
    if (n_stuck == 0) fail("stuck bit not reported");
    $display(
        "test pass bound: every tile scrubbed all %0d words in %0d periods, %0d slots held, %0d rewrites",
        WORDS, window, n_held - held_before, n_fix - fix_before);
    stuck_on = 0;
    @(negedge clk);
    if (word_of(stuck_tile, stuck_word) [stuck_bit] != gold[stuck_tile][stuck_word][stuck_bit])
      flip(stuck_tile, stuck_word, stuck_bit);
    periods(2 * PASS_PERIODS);
    if (dirty_words(-1, -1) != 0) fail($sformatf("%0d words not repaired", dirty_words(-1, -1)));
  endtask

  // A configuration write to a word whose rewrite is armed in tile 6, landing in the slot of
  // that rewrite while the other tiles scrub. The new word must stay, and the slot's address
  // is sent again because tile 6 lost its slot.
  task automatic test_write_pending();
    int word;
    int slot_addr;
    logic [63:0] code;
    word = 2 * 40 + 1;
    flip(6, word, 17);
    while (!(u_array.g_row[1].g_col[2].u_tile.u_mem.u_maint.pend_q.armed)) @(negedge clk);
    // The slot that armed the rewrite has left, and the rewrite slot leaves 32 cycles later
    // with the next address. The command is driven in that cycle, so both reach the tile in
    // the next one.
    slot_addr = (last_slot_addr + 1) % WORDS;
    while (cyc < last_slot_cycle + STOPPED_SLOT) @(negedge clk);
    clear_seen();
    fix_cycle[6] = -1;
    code = encode({$urandom(), $urandom()}, WGT_DATA_W);
    write_word(6, word, code);
    wait_slot_out();
    if (last_slot_addr != slot_addr)
      fail($sformatf(
           "slot address %0d after the lost slot, expected %0d again", last_slot_addr, slot_addr));
    for (int t = 0; t < TILES; t++) begin
      if (t != 6 && !seen[t][slot_addr])
        fail($sformatf("tile %0d did not scrub in the rewrite slot", t));
    end
    if (seen[6][slot_addr]) fail("tile 6 scrubbed in the slot its command took");
    cycles(4);
    if (!seen[6][slot_addr]) fail("tile 6 did not scrub the held address");
    if (fix_cycle[6] >= 0) fail("tile 6 rewrote after the write");
    repeat (4) wait_slot_out();
    if (word_of(6, word) != code) fail("configuration write lost");
    if (dirty_words(-1, -1) != 0) fail("words differ after the write");
    $display("test write with a rewrite pending: tile 6 word %0d kept its new contents", word);
  endtask

  // A start while a stopped-slot scrub read is in flight (delay 1), or computed in the cycle
  // of a slot, which the start then takes (delay 0).
  task automatic test_start_in_maint(input int delay);
    int addr;
    int slots_before;
    cfg.run_req = 1'b1;
    wait_state(SEQ_ARMED, 10);
    wait_slot_out();
    while (cyc < last_slot_cycle + STOPPED_SLOT - 1 + delay) @(negedge clk);
    addr = (last_slot_addr + 1) % WORDS;
    for (int t = 0; t < TILES; t += 3) flip(t, addr, 20 + t);
    slots_before = n_slots;
    accept = 1'b1;
    @(negedge clk);
    accept = 1'b0;
    cycles(2);
    if (delay == 0 && n_slots != slots_before) fail("slot left in the start cycle");
    if (delay == 1 && n_slots != slots_before + 1) fail("slot before the start missing");
    periods(4);
    stop_run();
    if (dirty_words(-1, -1) != 0)
      fail($sformatf("%0d words not repaired after a start, delay %0d", dirty_words(-1, -1), delay
           ));
    $display("test start during maintenance, delay %0d done", delay);
  endtask

  initial begin
    void'($urandom(32'h5eed_00a7));
    errors = 0;
    cyc = 0;
    foreach (gold[t, w]) gold[t][w] = '0;
    foreach (fix_cycle[t]) fix_cycle[t] = -1;
    rst_n = 1'b0;
    cfg = '0;
    cfg.ii = ii_t'(II);
    bank_cfg = '0;
    bank_cfg[0].egress_step = step_t'(4);
    accept = 1'b0;
    mem_cmd = '0;
    mem_wdata = '0;
    stuck_on = 0;
    n_fix = 0;
    n_scrub_ce = 0;
    n_stuck = 0;
    n_slots = 0;
    n_held = 0;
    n_zero = 0;
    last_slot_addr = -1;
    last_slot_cycle = -1;
    cycles(4);
    rst_n = 1'b1;

    test_zeroing();
    test_same_period();
    test_pass_bound();
    stop_run();
    test_write_pending();
    test_start_in_maint(1);
    test_start_in_maint(0);

    $display("slots %0d, held %0d, rewrites %0d, scrub corrections %0d, stuck reports %0d",
             n_slots, n_held, n_fix, n_scrub_ce, n_stuck);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "FAIL: time-out");
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on BLKSEQ */

endmodule
