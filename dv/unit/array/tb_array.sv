module tb_array;

  import rp_pkg::*;

  localparam int II = 16;
  localparam int PERIODS = 3;
  localparam int RUNS = 2;  // bank 0, then bank 1
  localparam int LOAD_CYCLE = MEM_DEPTH + 40;  // zeroing done, memories loaded
  localparam int START_CYCLE = LOAD_CYCLE + 100;  // cycle 0 of the first frame
  localparam int STOP_CYCLE = START_CYCLE + 2 + PERIODS * II;
  localparam int RUN_CYCLES = 100 + 2 + PERIODS * II;  // start to start
  localparam int BASE_CYCLE = START_CYCLE + RUN_CYCLES - 20;  // bank 1 base on the wires
  localparam int LAST_STOP_CYCLE = STOP_CYCLE + (RUNS - 1) * RUN_CYCLES;
  localparam int SCHED_BITS = 57;
  localparam int WGT_BITS = 53;
  localparam int HAM_BITS = 6;
  localparam int MEM_LAT = 4;  // command at the array input to the registered response

  // Error injection: one wrong bit in the path A word of (0,2) before period 1 reads it, and
  // two wrong bits in the weight word of the path A hop of (0,1) before period 2 reads it. The
  // hop then executes as idle, so (0,2) keeps the word of period 1 and sends it on.
  localparam int CE_INJECT_CYCLE = START_CYCLE + 12;
  localparam int CE_STEP_CYCLE = START_CYCLE + START_LAT + II + 2;
  localparam int UE_INJECT_CYCLE = START_CYCLE + 32;
  localparam int UE_STEP_CYCLE = START_CYCLE + START_LAT + 2 * II + 1;
  localparam int UE_PERIOD = 2;

  // Bank 1 base upsets in the second run: copy 1 on the wires reads 0 across the first period
  // sync, and one copy register of tile 9 is flipped in the second period
  localparam int BASE_WIRE_FIRST = START_CYCLE + RUN_CYCLES + 2 + II - 4;
  localparam int BASE_WIRE_LAST = BASE_WIRE_FIRST + 11;
  localparam int BASE_REG_CYCLE = START_CYCLE + RUN_CYCLES + 2 + 2 * II + 6;
  localparam int BASE_REG_TILE = 9;

  // Read-back sweep over every tile and both memories, after the runs
  localparam int SWEEP_CYCLE = LAST_STOP_CYCLE + 80;
  localparam int SWEEP_SPACING = 5;
  localparam int SWEEP_READS = 4 * TILES;
  localparam int SWEEP_FIRST_ADDR = 16;  // offset in a bank never executed at II 16
  // Double errors planted a few words ahead of the scrub pointer in three tiles, after the sweep
  localparam int FAULT_CYCLE = SWEEP_CYCLE + SWEEP_SPACING * SWEEP_READS + 20;
  localparam int FAULT_AHEAD = 6;
  localparam int FAULT_TILES[3] = '{11, 5, 14};
  localparam int END_CYCLE = FAULT_CYCLE + 32 * (2 * FAULT_AHEAD + 4);

  // Commands in each run, to the bank that is not running, in cycles from the run's start: a
  // write, its read-back, and a read that reaches the tiles with the slot sync and so waits
  // for the next slot.
  localparam int RUN_WRITE_REL = 8;
  localparam int RUN_READ_REL = 21;
  localparam int RUN_LATE_REL = 33;
  localparam int RUN_TILE = 6;
  localparam int RUN_OFFSET = 40;  // offset in the bank, never executed at II 16

  // Route codes and field positions of the schedule and weight words
  localparam logic [2:0] R_N = 3'd1;
  localparam logic [2:0] R_W = 3'd4;
  localparam logic [2:0] R_OB = 3'd5;
  localparam int POS_ROUTE_N = 54;
  localparam int POS_ROUTE_E = 51;
  localparam int POS_ROUTE_S = 48;
  localparam int POS_ROUTE_W = 45;
  localparam int POS_ROUTE_C = 42;
  localparam int POS_OB_SEL = 40;
  localparam int POS_MAC_EN = 39;
  localparam int POS_MAC_GROUP = 38;
  localparam int POS_MAC_CLEAR = 37;
  localparam int POS_MAC_MODE = 35;
  localparam int POS_MAC_SEL = 31;
  localparam int POS_RQ_EN = 28;
  localparam int POS_RQ_SRC = 24;
  localparam int POS_RQ_DST = 21;
  localparam int POS_RQ_MULT = 9;
  localparam int POS_RQ_SHIFT = 4;
  localparam int POS_RQ_RELU = 3;
  localparam int POS_CAP_SEND = 48;
  localparam int POS_CAP_GROUP = 49;
  localparam int POS_CAP_HIGH = 50;
  localparam int POS_CAP_DST = 51;

  logic                    clk;
  logic                    rst_n;
  logic                    stuck;
  logic     [IN_LINKS-1:0] edge_valid;
  link_t    [IN_LINKS-1:0] edge_data;
  logic     [    ROWS-1:0] egress_valid;
  link_t    [    ROWS-1:0] egress_data;
  tmr_bit_t                sync_start;
  tmr_bit_t                sync_stop;
  tmr_bit_t                sync_period;
  maint_t   [         2:0] sync_maint;
  mem_addr_t [        2:0] sync_base;
  tmr_bit_t                maint_armed;
  mem_cmd_t [         2:0] mem_cmd;
  logic     [   MEM_W-1:0] mem_wdata;
  logic                    mem_done;
  logic                    mem_refused;
  logic     [   MEM_W-1:0] mem_rdata;
  logic                    mem_ce;
  logic                    mem_ue;
  logic                    alarm;
  logic                    exec_ce;
  logic                    scrub_ce;
  logic                    scrub_ue;
  mem_addr_t               scrub_ue_addr;
  logic                    scrub_ue_mem;
  logic    [TILE_ID_W-1:0] scrub_ue_tile;
  tmr_bit_t                mem_req;
  logic                    lockstep_err;
  logic                    tmr_mismatch;
  logic                    running;

  rp_array #(
      .ROWS  (ROWS),
      .COLS  (COLS),
      .II_MIN(II_MIN_DEFAULT)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_edge_valid  (edge_valid),
      .i_edge_data   (edge_data),
      .o_egress_valid(egress_valid),
      .o_egress_data (egress_data),
      .i_sync_start  (sync_start),
      .i_sync_stop   (sync_stop),
      .i_sync_period (sync_period),
      .i_sync_maint  (sync_maint),
      .i_sync_base   (sync_base),
      .i_ii          (ii_t'(II)),
      .i_mem_cmd     (mem_cmd),
      .i_mem_wdata   (mem_wdata),
      .o_mem_done    (mem_done),
      .o_mem_refused (mem_refused),
      .o_mem_rdata   (mem_rdata),
      .o_mem_ce      (mem_ce),
      .o_mem_ue      (mem_ue),
      .o_alarm       (alarm),
      .o_exec_ce     (exec_ce),
      .o_scrub_ce    (scrub_ce),
      .o_scrub_ue    (scrub_ue),
      .o_scrub_ue_addr(scrub_ue_addr),
      .o_scrub_ue_mem(scrub_ue_mem),
      .o_scrub_ue_tile(scrub_ue_tile),
      .o_lockstep_err(lockstep_err),
      .o_tmr_mismatch(tmr_mismatch),
      .o_stuck       (stuck),
      .o_maint_armed (maint_armed),
      .o_mem_req     (mem_req),
      .o_running     (running)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;
  int cycle = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 30) $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  // QUIET AFTER RESET
  // Nothing has run yet, so no event output may be raised from reset until the memories load.
  always @(posedge clk) begin
    if (rst_n && cycle < LOAD_CYCLE &&
        (alarm || exec_ce || scrub_ce || scrub_ue || lockstep_err || tmr_mismatch || stuck ||
         mem_done || mem_refused || running))
      fail("event output raised before any command or sync");
  end

  // SECDED ENCODER
  // Data bit i sits at the i-th positive integer that is not a power of two; check bit j < 6
  // is the XOR of the data bits whose position has bit j set, and check bit 6 is the parity
  // of the data and of checks 0 to 5.
  function automatic logic [63:0] encode(input logic [63:0] data, input int data_bits);
    logic [HAM_BITS:0] check;
    int pos;
    check = '0;
    pos   = 1;
    for (int i = 0; i < data_bits; i++) begin
      pos++;
      while ((pos & (pos - 1)) == 0) pos++;
      for (int j = 0; j < HAM_BITS; j++) begin
        if (((pos >> j) & 1) == 1) check[j] ^= data[i];
      end
    end
    for (int i = 0; i < data_bits; i++) check[HAM_BITS] ^= data[i];
    for (int j = 0; j < HAM_BITS; j++) check[HAM_BITS] ^= check[j];
    return (data & ((64'd1 << data_bits) - 64'd1)) | (64'(check) << data_bits);
  endfunction

  // MEMORY IMAGES
  logic [63:0] sched_img[TILES][MEM_DEPTH];
  logic [63:0] wgt_img  [TILES][MEM_DEPTH];

  function automatic int tile_index(input int row, input int col);
    return row * COLS + col;
  endfunction

  function automatic logic [63:0] route_word(input logic [2:0] north, input logic [2:0] east,
                                             input logic [2:0] south, input logic [2:0] west,
                                             input logic [2:0] comp);
    return (64'(north) << POS_ROUTE_N) | (64'(east) << POS_ROUTE_E) |
        (64'(south) << POS_ROUTE_S) | (64'(west) << POS_ROUTE_W) | (64'(comp) << POS_ROUTE_C);
  endfunction

  // Output buffer word ob_sel sent east
  function automatic logic [63:0] send_word(input int ob_sel);
    return route_word(0, R_OB, 0, 0, 0) | (64'(ob_sel) << POS_OB_SEL);
  endfunction

  function automatic logic [63:0] mac_word(input int group, input int clear, input int mode,
                                           input int sel);
    return (64'd1 << POS_MAC_EN) | (64'(group) << POS_MAC_GROUP) |
        (64'(clear) << POS_MAC_CLEAR) | (64'(mode) << POS_MAC_MODE) | (64'(sel) << POS_MAC_SEL);
  endfunction

  function automatic logic [63:0] rq_word(input int src, input int dst, input int mult,
                                          input int shift, input int relu);
    return (64'd1 << POS_RQ_EN) | (64'(src) << POS_RQ_SRC) | (64'(dst) << POS_RQ_DST) |
        (64'(mult) << POS_RQ_MULT) | (64'(shift) << POS_RQ_SHIFT) | (64'(relu) << POS_RQ_RELU);
  endfunction

  function automatic logic [63:0] wgt_data(input int weight[LANES]);
    logic [63:0] data;
    data = '0;
    for (int i = 0; i < LANES; i++) data |= 64'(weight[i] & 6'h3f) << (WGT_W * i);
    return data;
  endfunction

  function automatic logic [63:0] cap_bits(input int group, input int high, input int dst);
    return (64'd1 << POS_CAP_SEND) | (64'(group) << POS_CAP_GROUP) |
        (64'(high) << POS_CAP_HIGH) | (64'(dst) << POS_CAP_DST);
  endfunction

  // REFERENCE ARITHMETIC
  function automatic longint round_shift(input longint value, input int shift);
    longint q;
    longint rem;
    longint half;
    if (shift == 0) return value;
    q    = value >>> shift;
    rem  = value - (q <<< shift);
    half = 64'sd1 <<< (shift - 1);
    if (rem > half || (rem == half && (q & 1) == 1)) q++;
    return q;
  endfunction

  function automatic logic [7:0] requant(input longint acc, input int mult, input int shift,
                                         input int relu);
    longint y;
    y = round_shift(acc * longint'(mult), shift);
    if (relu != 0) begin
      if (y < 0) y = 0;
      if (y > 255) y = 255;
    end else begin
      if (y < -128) y = -128;
      if (y > 127) y = 127;
    end
    return 8'(y);
  endfunction

  function automatic longint wrap24(input longint value);
    longint low;
    low = value & 64'hff_ffff;
    return (low >= 64'h80_0000) ? low - 64'h100_0000 : low;
  endfunction

  // TEST DATA
  // Both runs take the same frames. The two banks place the same steps with their own weights
  // and requantization, so the compute results differ between the runs.
  link_t [PERIODS-1:0][FE_WORDS-1:0][ROWS+COLS-1:0] word;
  int    weight_a[RUNS][LANES];
  int    weight_b[RUNS][LANES];
  int    weight_c[RUNS][LANES];
  int    rq_mult_a[RUNS];
  int    rq_mult_b[RUNS];
  int    rq_mult_c[RUNS];
  int    rq_shift_a = 17;
  int    rq_shift_b = 19;
  int    rq_shift_c = 16;

  typedef struct {
    int    cycle;
    int    row;
    link_t data;
    string what;
  } egress_t;

  egress_t expected[$];

  // Schedule, in the tiles it touches, at offsets from the bank base:
  //   path A: link 0 word 0 goes east along row 0 from step 0, south down column 3 from step 3,
  //           and leaves (3,3) east at step 6
  //   path B: link 5 word 0 goes south from (0,1) at step 0, east along row 1, leaves at step 3
  //   path C: (2,0) multiplies words 1 and 2 of link 2 into its lane accumulators at steps 1
  //           and 2, requantizes lanes 5 and 2 into output buffer word 0 at steps 4 and 5,
  //           sends word 0 east at step 7, and it leaves (2,3) at step 10
  //   path D: (3,0) loads word 0 of link 3 into its compute input at step 0, accumulates its low
  //           byte into both capture registers at step 1, sends capture 1 into word 2 at step 3,
  //           requantizes capture 0 into the high byte of word 1 at step 3 while a capture send
  //           of capture 0 writes the same word in step 4, and sends words 1 and 2 east at steps
  //           5 and 6; they leave (3,3) at steps 8 and 9
  task automatic place_program(input int r);
    int b;
    b = r * BANK_DEPTH;
    sched_img[tile_index(0, 0)][b+0] = route_word(0, R_W, 0, 0, 0);
    sched_img[tile_index(0, 1)][b+1] = route_word(0, R_W, 0, 0, 0);
    sched_img[tile_index(0, 2)][b+2] = route_word(0, R_W, 0, 0, 0);
    sched_img[tile_index(0, 3)][b+3] = route_word(0, 0, R_W, 0, 0);
    sched_img[tile_index(1, 3)][b+4] = route_word(0, 0, R_N, 0, 0);
    sched_img[tile_index(2, 3)][b+5] = route_word(0, 0, R_N, 0, 0);
    sched_img[tile_index(3, 3)][b+6] = route_word(0, R_N, 0, 0, 0);

    sched_img[tile_index(0, 1)][b+0] = route_word(0, 0, R_N, 0, 0);
    sched_img[tile_index(1, 1)][b+1] = route_word(0, R_N, 0, 0, 0);
    sched_img[tile_index(1, 2)][b+2] = route_word(0, R_W, 0, 0, 0);
    sched_img[tile_index(1, 3)][b+3] = route_word(0, R_W, 0, 0, 0);

    sched_img[tile_index(2, 0)][b+1] = mac_word(0, 1, 0, 6);
    wgt_img[tile_index(2, 0)][b+1] = wgt_data(weight_a[r]);
    sched_img[tile_index(2, 0)][b+2] = mac_word(0, 0, 0, 7);
    wgt_img[tile_index(2, 0)][b+2] = wgt_data(weight_b[r]);
    sched_img[tile_index(2, 0)][b+4] = rq_word(5, 0, rq_mult_a[r], rq_shift_a, 1);
    sched_img[tile_index(2, 0)][b+5] = rq_word(2, 1, rq_mult_b[r], rq_shift_b, 0);
    sched_img[tile_index(2, 0)][b+7] = send_word(0);
    sched_img[tile_index(2, 1)][b+8] = route_word(0, R_W, 0, 0, 0);
    sched_img[tile_index(2, 2)][b+9] = route_word(0, R_W, 0, 0, 0);
    sched_img[tile_index(2, 3)][b+10] = route_word(0, R_W, 0, 0, 0);

    sched_img[tile_index(3, 0)][b+0] = route_word(0, 0, 0, 0, R_W);
    sched_img[tile_index(3, 0)][b+1] = mac_word(1, 1, 0, 8);
    wgt_img[tile_index(3, 0)][b+1] = wgt_data(weight_c[r]);
    wgt_img[tile_index(3, 0)][b+3] = cap_bits(1, 0, 2);
    sched_img[tile_index(3, 0)][b+3] = rq_word(8, 3, rq_mult_c[r], rq_shift_c, 1);
    wgt_img[tile_index(3, 0)][b+4] = cap_bits(0, 0, 1);
    sched_img[tile_index(3, 0)][b+5] = send_word(1);
    sched_img[tile_index(3, 0)][b+6] = send_word(2);
    sched_img[tile_index(3, 1)][b+6] = route_word(0, R_W, 0, 0, 0);
    sched_img[tile_index(3, 1)][b+7] = route_word(0, R_W, 0, 0, 0);
    sched_img[tile_index(3, 2)][b+7] = route_word(0, R_W, 0, 0, 0);
    sched_img[tile_index(3, 2)][b+8] = route_word(0, R_W, 0, 0, 0);
    sched_img[tile_index(3, 3)][b+8] = route_word(0, R_W, 0, 0, 0);
    sched_img[tile_index(3, 3)][b+9] = route_word(0, R_W, 0, 0, 0);
  endtask

  task automatic build_schedule();
    foreach (sched_img[t, a]) begin
      if (a % BANK_DEPTH >= SWEEP_FIRST_ADDR) begin
        sched_img[t][a] = {$urandom(), $urandom()} & ((64'd1 << SCHED_BITS) - 64'd1);
        wgt_img[t][a]   = {$urandom(), $urandom()} & ((64'd1 << WGT_BITS) - 64'd1);
      end else begin
        sched_img[t][a] = '0;
        wgt_img[t][a]   = '0;
      end
    end
    for (int r = 0; r < RUNS; r++) begin
      for (int i = 0; i < LANES; i++) begin
        weight_a[r][i] = $urandom_range(63) - 32;
        weight_b[r][i] = $urandom_range(63) - 32;
        weight_c[r][i] = $urandom_range(63) - 32;
      end
    end
    weight_a[0][5] = 31;
    weight_b[0][5] = 17;
    weight_a[0][2] = -29;
    weight_b[0][2] = -32;
    weight_a[1][5] = 27;
    weight_b[1][5] = 9;
    weight_a[1][2] = -31;
    weight_b[1][2] = -20;
    rq_mult_a[0] = 1500 + $urandom_range(500);
    rq_mult_b[0] = 2000 + $urandom_range(1000);
    rq_mult_c[0] = 3000 + $urandom_range(1000);
    rq_mult_a[1] = 1000 + $urandom_range(400);
    rq_mult_b[1] = 3100 + $urandom_range(800);
    rq_mult_c[1] = 2000 + $urandom_range(800);
    for (int r = 0; r < RUNS; r++) place_program(r);

    foreach (sched_img[t, a]) begin
      sched_img[t][a] = encode(sched_img[t][a], SCHED_BITS);
      wgt_img[t][a]   = encode(wgt_img[t][a], WGT_BITS);
    end
  endtask

  // Expected egress words of every period, from the step semantics
  task automatic build_expected();
    int differ;
    differ = 0;
    for (int r = 0; r < RUNS; r++) begin
      for (int p = 0; p < PERIODS; p++) begin
        int base;
        longint acc;
        longint cap0;
        longint cap1;
        logic [7:0] low;
        logic [7:0] high;
        egress_t e;
        base = START_CYCLE + r * RUN_CYCLES + START_LAT + p * II;

        e = '{base + 3, 1, word[p][0][ROWS+1], "path B"};
        expected.push_back(e);
        if (r == 0 && p == UE_PERIOD) e = '{base + 6, 3, word[p-1][0][0], "path A after an idle hop"};
        else e = '{base + 6, 3, word[p][0][0], "path A"};
        expected.push_back(e);

        cap0 = 0;
        cap1 = 0;
        for (int i = 0; i < GROUP_LANES; i++) begin
          cap0 += longint'(word[p][0][3][7:0]) * weight_c[r][i];
          cap1 += longint'(word[p][0][3][7:0]) * weight_c[r][GROUP_LANES+i];
        end
        high = requant(wrap24(cap0), rq_mult_c[r], rq_shift_c, 1);
        e = '{base + 8, 3, {high, 8'(cap0)}, "path D, requant and capture send in one word"};
        expected.push_back(e);
        e = '{base + 9, 3, 16'(cap1), "path D, capture send"};
        expected.push_back(e);

        acc = longint'(word[p][1][2][7:0]) * weight_a[r][5];
        acc += longint'(word[p][2][2][15:8]) * weight_b[r][5];
        low = requant(wrap24(acc), rq_mult_a[r], rq_shift_a, 1);
        acc = longint'(word[p][1][2][7:0]) * weight_a[r][2];
        acc += longint'(word[p][2][2][15:8]) * weight_b[r][2];
        high = requant(wrap24(acc), rq_mult_b[r], rq_shift_b, 0);
        e = '{base + 10, 2, {high, low}, "path C"};
        expected.push_back(e);
      end
    end

    // The bank 1 run must not be able to pass on the bank 0 program
    for (int i = 0; i < expected.size() / RUNS; i++) begin
      if (expected[i].data != expected[i+expected.size()/RUNS].data) differ++;
    end
    if (differ < 2 * PERIODS) fail($sformatf("only %0d egress words differ between the banks", differ));
  endtask

  // BACKDOOR ACCESS
  event load_memories;
  event flip_event;
  int   flip_tile;
  bit   flip_mem;
  int   flip_addr;
  int   flip_idx;

  for (genvar r = 0; r < ROWS; r++) begin : g_load_row
    for (genvar c = 0; c < COLS; c++) begin : g_load_col
      always @(load_memories) begin
        for (int a = 0; a < MEM_DEPTH; a++) begin
          u_dut.g_row[r].g_col[c].u_tile.u_mem.u_sched_ram.mem_r[a] = sched_img[r*COLS+c][a];
          u_dut.g_row[r].g_col[c].u_tile.u_mem.u_wgt_ram.mem_r[a]   = wgt_img[r*COLS+c][a];
        end
      end
      always @(flip_event) begin
        if (flip_tile == r * COLS + c) begin
          if (flip_mem) begin
            u_dut.g_row[r].g_col[c].u_tile.u_mem.u_wgt_ram.mem_r[flip_addr][flip_idx] ^= 1'b1;
          end else begin
            u_dut.g_row[r].g_col[c].u_tile.u_mem.u_sched_ram.mem_r[flip_addr][flip_idx] ^= 1'b1;
          end
        end
      end
    end
  end

  logic [TILES-1:0][MEM_DEPTH-1:0][1:0][63:0] mem_view;

  for (genvar r = 0; r < ROWS; r++) begin : g_view_row
    for (genvar c = 0; c < COLS; c++) begin : g_view_col
      for (genvar a = 0; a < MEM_DEPTH; a++) begin : g_view_addr
        assign mem_view[r*COLS+c][a][0] = u_dut.g_row[r].g_col[c].u_tile.u_mem.u_sched_ram.mem_r[a];
        assign mem_view[r*COLS+c][a][1] = u_dut.g_row[r].g_col[c].u_tile.u_mem.u_wgt_ram.mem_r[a];
      end
    end
  end

  function automatic logic [63:0] mem_word(input int tile, input bit mem, input int addr);
    return mem_view[tile][addr][mem];
  endfunction

  // The flip lands before the next clock edge, when the waiting process has run.
  task automatic flip_bit(input int tile, input bit mem, input int addr, input int bit_idx);
    flip_tile = tile;
    flip_mem  = mem;
    flip_addr = addr;
    flip_idx  = bit_idx;
    ->flip_event;
    #0;
  endtask

  // COMMANDS
  // Expected error status of a read: 0 clean, 1 corrected, 2 uncorrectable, 3 either clean or
  // corrected (a word with an injected single error that maintenance may have repaired).
  // A command to a running array has no due cycle until the slot it takes is driven.
  typedef struct {
    int cycle;
    int tile;
    bit mem;
    int addr;
    int status;
    bit we;
    bit run;
    int due;
  } cmd_t;

  cmd_t pending[$];
  int cmd_count = 0;
  int run_count = 0;
  int run_slot_count = 0;
  logic [MEM_W-1:0] wdata_held = '0;
  int exp_req = -1;  // o_mem_req expected in a slot cycle, -1 in other cycles
  bit fault_seen = 0;
  int fault_word = 0;
  bit fault_mem = 0;
  int sweep_count = 0;
  int egress_seen = 0;

  function automatic logic [63:0] expected_rdata(input int tile, input bit mem, input int addr);
    return mem ? wgt_img[tile][addr] & ((64'd1 << WGT_BITS) - 64'd1) :
        sched_img[tile][addr] & ((64'd1 << SCHED_BITS) - 64'd1);
  endfunction

  task automatic issue(input int now, input int tile, input bit mem, input int addr,
                       input int status);
    mem_cmd_t cmd;
    cmd_t     c;
    cmd.req  = 1'b1;
    cmd.we   = 1'b0;
    cmd.mem  = mem;
    cmd.tile = TILE_ID_W'(tile);
    cmd.addr = MEM_ADDR_W'(addr);
    mem_cmd  = {cmd, cmd, cmd};
    c        = '{now, tile, mem, addr, status, 1'b0, 1'b0, now + MEM_LAT};
    pending.push_back(c);
    cmd_count++;
  endtask

  // A command while the tiles run. A write sends a new word and keeps it on the data bus
  // until the next write, and the image follows it.
  task automatic issue_run(input int now, input int tile, input bit we, input bit mem,
                           input int addr);
    mem_cmd_t    cmd;
    cmd_t        c;
    logic [63:0] data;
    cmd.req  = 1'b1;
    cmd.we   = we;
    cmd.mem  = mem;
    cmd.tile = TILE_ID_W'(tile);
    cmd.addr = MEM_ADDR_W'(addr);
    mem_cmd  = {cmd, cmd, cmd};
    if (we) begin
      data = {$urandom(), $urandom()};
      if (mem) begin
        wgt_img[tile][addr] = encode(data, WGT_BITS);
        wdata_held = wgt_img[tile][addr];
      end else begin
        sched_img[tile][addr] = encode(data, SCHED_BITS);
        wdata_held = sched_img[tile][addr];
      end
      mem_wdata = wdata_held;
    end
    c = '{now, tile, mem, addr, 0, we, 1'b1, -1};
    pending.push_back(c);
    cmd_count++;
    run_count++;
  endtask

  // Read-back sweep: four reads per tile, both memories, with a clean word, a single error and
  // a double error planted just before the command, while every other tile is idle.
  task automatic sweep(input int now);
    int index;
    int tile;
    bit mem;
    int addr;
    int kind;
    int width;
    int first;
    if (now < SWEEP_CYCLE || (now - SWEEP_CYCLE) % SWEEP_SPACING != 0) return;
    index = (now - SWEEP_CYCLE) / SWEEP_SPACING;
    if (index >= SWEEP_READS) return;
    tile  = index % TILES;
    mem   = 1'((index / TILES) % 2);
    addr  = (index / (2 * TILES)) * BANK_DEPTH + SWEEP_FIRST_ADDR +
        (index * 7) % (BANK_DEPTH - SWEEP_FIRST_ADDR);
    kind  = (index / (2 * TILES) + tile) % 3;
    width = mem ? WGT_BITS + HAM_BITS + 1 : SCHED_BITS + HAM_BITS + 1;
    first = $urandom_range(width - 1);
    if (kind >= 1) flip_bit(tile, mem, addr, first);
    if (kind == 2) flip_bit(tile, mem, addr, (first + 1 + $urandom_range(width - 2)) % width);
    issue(now, tile, mem, addr, kind);
    sweep_count++;
  endtask

  // MAINTENANCE SYNC
  // In place of the sequencer: zeroing right after reset, the slot of the reserved step while
  // running, one slot every 32 cycles while stopped, and the scrub pointer, which holds after a
  // slot in which a tile was armed or a command reached the tiles.
  int zero_words = 0;
  int stopped_count = 0;
  int scrub_ptr = 0;
  bit tiles_run = 0;

  function automatic bit vote(input tmr_bit_t copies);
    return (copies[0] & copies[1]) | (copies[1] & copies[2]) | (copies[0] & copies[2]);
  endfunction

  task automatic drive_maint(input int now);
    maint_t m;
    int     rel;
    bit     run_wait;
    m   = '0;
    exp_req = -1;
    rel = (now - START_CYCLE) % RUN_CYCLES;
    if (!rst_n) begin
      zero_words    = 0;
      stopped_count = 0;
      scrub_ptr     = 0;
      tiles_run     = 0;
    end else if (zero_words < MEM_DEPTH) begin
      m.slot = 1'b1;
      m.zero = 1'b1;
      m.addr = MAINT_ADDR_W'(2 * zero_words);
      zero_words++;
    end else begin
      if (vote(sync_start)) tiles_run = 1;
      if (vote(sync_stop)) tiles_run = 0;
      if (tiles_run) begin
        stopped_count = 0;
        m.slot = (rel >= II + 1) && ((rel - 1) % II == 0);
      end else begin
        stopped_count++;
        if (stopped_count == 32) begin
          stopped_count = 0;
          m.slot = !vote(sync_start);
        end
      end
      m.arm  = !vote(maint_armed);
      m.addr = MAINT_ADDR_W'(scrub_ptr);
      // A command waiting in a running tile takes this slot, which holds the pointer too
      run_wait = tiles_run && (pending.size() > 0) && pending[0].run && (pending[0].due < 0)
          && (pending[0].cycle < now);
      if (m.slot) begin
        exp_req = int'(vote({mem_cmd[2].req, mem_cmd[1].req, mem_cmd[0].req}) || run_wait);
        if (run_wait) begin
          pending[0].due = now + MEM_LAT - 1;
          run_slot_count++;
        end
      end
      if (m.slot && !vote(maint_armed) && exp_req == 0)
        scrub_ptr = (scrub_ptr + 1) % (2 * MEM_DEPTH);
    end
    sync_maint = {m, m, m};
  endtask

  // Inputs for the cycle that has just begun
  task automatic drive(input int now);
    int rel;
    int tile;
    int addr;
    edge_valid  = '0;
    edge_data   = '0;
    sync_start  = '0;
    sync_stop   = '0;
    sync_period = '0;
    mem_cmd     = '0;
    mem_wdata   = wdata_held;

    for (int r = 0; r < RUNS; r++) begin
      rel = now - START_CYCLE - r * RUN_CYCLES;
      if (rel == 2) sync_start = '1;
      for (int p = 1; p < PERIODS; p++) if (rel == 2 + p * II) sync_period = '1;
      if (rel == STOP_CYCLE - START_CYCLE) sync_stop = '1;

      for (int p = 0; p < PERIODS; p++) begin
        for (int k = 0; k < FE_WORDS; k++) begin
          if (rel == p * II + START_LAT - 1 + k) begin
            edge_valid[ROWS+COLS-1:0] = '1;
            edge_data[ROWS+COLS-1:0]  = word[p][k];
          end
        end
      end
    end

    sync_base = {3{mem_addr_t'((now >= BASE_CYCLE) ? BANK_DEPTH : 0)}};
    if (now >= BASE_WIRE_FIRST && now <= BASE_WIRE_LAST) sync_base[1] = '0;

    // One schedule read every 7 cycles before the first run and after it
    if ((now >= LOAD_CYCLE + 20 && now < LOAD_CYCLE + 80) ||
        (now >= STOP_CYCLE + 20 && now < STOP_CYCLE + 60)) begin
      if (now % 7 == 0) begin
        tile = cmd_count % TILES;
        addr = cmd_count % 12;
        issue(now, tile, 1'b0, addr, (tile == 2 && addr == 2) ? 3 : 0);
      end
    end
    // Commands to the other bank while each bank runs
    for (int r = 0; r < RUNS; r++) begin
      rel  = now - START_CYCLE - r * RUN_CYCLES;
      addr = (1 - r) * BANK_DEPTH + RUN_OFFSET + r;
      if (rel == RUN_WRITE_REL) issue_run(now, RUN_TILE + r, 1'b1, 1'(r), addr);
      if (rel == RUN_READ_REL) issue_run(now, RUN_TILE + r, 1'b0, 1'(r), addr);
      if (rel == RUN_LATE_REL) issue_run(now, 15 - r, 1'b0, 1'(1 - r), addr + 3);
    end
    sweep(now);
    drive_maint(now);
    fault(now);
  endtask

  // SCRUB FAULT ADDRESS
  task automatic fault(input int now);
    int target;
    if (now != FAULT_CYCLE) return;
    target     = (scrub_ptr + FAULT_AHEAD) % (2 * MEM_DEPTH);
    fault_word = target / 2;
    fault_mem  = 1'(target % 2);
    foreach (FAULT_TILES[i]) begin
      flip_bit(FAULT_TILES[i], fault_mem, fault_word, 3);
      flip_bit(FAULT_TILES[i], fault_mem, fault_word, 20);
    end
  endtask

  function automatic bit has_double(input int tile, input bit mem, input int addr);
    logic [63:0] img;
    img = mem ? wgt_img[tile][addr] : sched_img[tile][addr];
    return $countones(mem_word(tile, mem, addr) ^ img) == 2;
  endfunction

  // Outputs of the cycle, sampled before the next edge
  task automatic check(input int now);
    logic [ROWS-1:0] want_valid;
    link_t [ROWS-1:0] want_data;
    string what[ROWS];
    int rel;
    cmd_t c;
    bit resp_due;

    want_valid = '0;
    want_data  = '0;
    foreach (expected[i]) begin
      if (expected[i].cycle == now) begin
        want_valid[expected[i].row] = 1'b1;
        want_data[expected[i].row]  = expected[i].data;
        what[expected[i].row]       = expected[i].what;
      end
    end
    for (int r = 0; r < ROWS; r++) begin
      if (egress_valid[r] != want_valid[r]) begin
        fail($sformatf("egress %0d valid %0b, expected %0b", r, egress_valid[r], want_valid[r]));
      end else if (want_valid[r]) begin
        egress_seen++;
        if (egress_data[r] != want_data[r]) begin
          fail($sformatf(
               "egress %0d (%s) data %h, expected %h", r, what[r], egress_data[r], want_data[r]));
        end
      end
    end

    case (run_due(now))
      0: if (running) fail("array running");
      1: if (!running) fail("array not running");
      default: ;
    endcase
    // Events: the corrected word raises o_exec_ce and the uncorrectable one o_alarm, each in
    // the cycle after the step executes; maintenance may report either word once it is injected
    if (alarm != (now == UE_STEP_CYCLE + 1)) fail($sformatf("alarm %0b", alarm));
    if (exec_ce != (now == CE_STEP_CYCLE + 1) && now < START_CYCLE + START_LAT + 2 * II) begin
      fail($sformatf("exec_ce %0b", exec_ce));
    end
    if (exec_ce && now >= START_CYCLE + RUN_CYCLES) fail("exec_ce in the bank 1 run");
    if ((scrub_ce || scrub_ue) && now < CE_INJECT_CYCLE) fail("scrub event before injection");
    if (lockstep_err || tmr_mismatch != (mismatch_due(now) || base_mismatch_due(now))) begin
      fail($sformatf("lockstep %0b tmr %0b", lockstep_err, tmr_mismatch));
    end

    // A scrub double error names its word and the lowest tile that holds it
    if (scrub_ue) begin
      if (!has_double(int'(scrub_ue_tile), scrub_ue_mem, int'(scrub_ue_addr)))
        fail($sformatf("scrub fault at tile %0d word %0d/%0d, which holds no double error",
                       scrub_ue_tile, scrub_ue_mem, scrub_ue_addr));
      for (int t = 0; t < int'(scrub_ue_tile); t++)
        if (has_double(t, scrub_ue_mem, int'(scrub_ue_addr)))
          fail($sformatf("scrub fault at tile %0d, but tile %0d holds it too", scrub_ue_tile, t));
      if (now > FAULT_CYCLE && int'(scrub_ue_addr) == fault_word && scrub_ue_mem == fault_mem) begin
        if (scrub_ue_tile != TILE_ID_W'(5)) fail("planted scrub fault not named at tile 5");
        fault_seen = 1;
      end
    end

    // Commands in a slot
    if (exp_req >= 0 && vote(mem_req) != 1'(exp_req))
      fail($sformatf("memory request %0b in a slot, expected %0d", vote(mem_req), exp_req));

    // Responses, MEM_LAT cycles after the command, or MEM_LAT - 1 after the slot it waited for
    resp_due = (pending.size() > 0) && (now == pending[0].due);
    if (!resp_due) begin
      if (mem_done || mem_refused || mem_ce || mem_ue || mem_rdata != '0)
        fail("response at an unexpected cycle");
      return;
    end
    c = pending.pop_front();
    if (!mem_done || mem_refused) begin
      fail($sformatf("no response to the command to tile %0d", c.tile));
    end else if (c.we) begin
      if (mem_ce || mem_ue || mem_rdata != '0) fail("write returned data or status");
      if (mem_word(c.tile, c.mem, c.addr) != (c.mem ? wgt_img[c.tile][c.addr] :
                                              sched_img[c.tile][c.addr]))
        fail($sformatf("write to tile %0d word %0d/%0d lost", c.tile, c.mem, c.addr));
    end else begin
      if (c.status != 2 && mem_rdata != expected_rdata(c.tile, c.mem, c.addr)) begin
        fail($sformatf(
             "tile %0d memory %0d word %0d read %h, expected %h",
             c.tile,
             c.mem,
             c.addr,
             mem_rdata,
             expected_rdata(
                 c.tile, c.mem, c.addr
             )
             ));
      end
      if ((c.status == 0 && (mem_ce || mem_ue)) || (c.status == 1 && (!mem_ce || mem_ue)) ||
          (c.status == 2 && (mem_ce || !mem_ue)) || (c.status == 3 && mem_ue)) begin
        fail($sformatf(
             "tile %0d memory %0d word %0d status ce %0b ue %0b, expected kind %0d",
             c.tile,
             c.mem,
             c.addr,
             mem_ce,
             mem_ue,
             c.status
             ));
      end
    end
  endtask

  // 1 while a run is due, 0 outside every run, 2 in the cycles the stop takes
  function automatic int run_due(input int now);
    int rel;
    for (int r = 0; r < RUNS; r++) begin
      rel = now - START_CYCLE - r * RUN_CYCLES;
      if (rel >= 3 && rel <= 2 + PERIODS * II) return 1;
      if (rel > 2 + PERIODS * II && rel < 5 + PERIODS * II) return 2;
    end
    return 0;
  endfunction

  // A wrong copy on the wires is registered by the tile, voted, registered with the tile's
  // mismatch flags and then by the array.
  function automatic bit base_mismatch_due(input int now);
    return (now - 3 >= BASE_WIRE_FIRST && now - 3 <= BASE_WIRE_LAST) || now - 2 == BASE_REG_CYCLE;
  endfunction

  task automatic upset_base_copy(input int now);
    if (now == BASE_REG_CYCLE)
      u_dut.g_row[BASE_REG_TILE/COLS].g_col[BASE_REG_TILE%COLS].u_tile.u_ctrl.base_copy_r[0] ^=
          mem_addr_t'(BANK_DEPTH);
  endtask

  `include "tb_array_upset.svh"

  initial begin
    void'($urandom(32'd4711));
    foreach (word[p, k, l]) word[p][k][l] = link_t'($urandom());
    build_schedule();
    build_expected();

    rst_n = 1'b0;
    drive(0);
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    while (cycle < END_CYCLE) begin
      @(posedge clk);
      #1;
      cycle++;
      if (cycle == LOAD_CYCLE) begin
        for (int t = 0; t < TILES; t++) begin
          for (int a = 0; a < MEM_DEPTH; a++) begin
            if (mem_word(t, 0, a) != '0 || mem_word(t, 1, a) != '0)
              fail($sformatf("tile %0d word %0d not zeroed by cycle %0d", t, a, LOAD_CYCLE));
          end
        end
        ->load_memories;
      end
      if (cycle == CE_INJECT_CYCLE) flip_bit(tile_index(0, 2), 1'b0, 2, POS_ROUTE_E);
      if (cycle == UE_INJECT_CYCLE) begin
        flip_bit(tile_index(0, 1), 1'b1, 1, 0);
        flip_bit(tile_index(0, 1), 1'b1, 1, 1);
      end
      drive(cycle);
      plan_upsets(cycle);
      #1;
      apply_upsets(cycle);
      upset_base_copy(cycle);
      #2;
      if (cycle > LOAD_CYCLE) check(cycle);
    end

    if (egress_seen != 5 * PERIODS * RUNS) fail($sformatf("%0d egress words seen", egress_seen));
    if (run_count != 3 * RUNS || run_slot_count != run_count)
      fail($sformatf("%0d commands while running, %0d of them in a slot", run_count,
                     run_slot_count));
    if (!fault_seen) fail("planted scrub fault not reported");
    if (sweep_count != SWEEP_READS) fail($sformatf("%0d sweep reads", sweep_count));
    if (pending.size() != 0) fail("command left without a response");
    if (upsets_done != resp_upsets.size()) fail($sformatf("%0d response upsets made", upsets_done));
    if (errors == 0) begin
      $display("PASS tb_array: %0d runs of %0d periods, %0d egress words, %0d commands (%0d running)",
               RUNS, PERIODS, egress_seen, cmd_count, run_count);
      $finish;
    end else begin
      $display("FAIL tb_array: %0d errors", errors);
      $fatal(1, "tb_array failed");
    end
  end

  initial begin
    #10ms;
    $display("FAIL tb_array: timeout");
    $fatal(1, "timeout");
  end

endmodule
