// Unit testbench of the configuration table: corrector, write-back and background scrub.
module tb_cfg_table_width #(
    parameter int DATA_W = 160,
    parameter int unsigned SEED = 1
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_checks,
    output int   o_failures
);

  // verilator lint_off WIDTHEXPAND
  // Every checked field is compared as a codeword-wide number.

  // Hamming bits from the code definition, independent of rp_pkg
  function automatic int hamming_bits();
    int r;
    r = 0;
    while ((1 << r) < DATA_W + r + 1) r++;
    return r;
  endfunction

  localparam int WORDS = 4;
  localparam int SCRUB_PERIOD = 256;
  localparam int RESET_CYCLES = 4;
  localparam int ECC_W = hamming_bits() + 1;
  localparam int CODE_W = DATA_W + ECC_W;
  localparam int RANDOM_FIRST = 4400;
  localparam int RANDOM_SLOTS = 16;
  localparam int RANDOM_LAST = RANDOM_FIRST + RANDOM_SLOTS * SCRUB_PERIOD;
  localparam int LAST_CYCLE = RANDOM_LAST + SCRUB_PERIOD + 10;

  typedef logic [DATA_W-1:0] data_t;
  typedef logic [CODE_W-1:0] code_t;

  logic        rst_n = 1'b0;
  logic        frame_rd = 1'b0;
  logic  [1:0] frame_idx = '0;
  logic        host_we = 1'b0;
  logic        host_rd = 1'b0;
  logic  [1:0] host_idx = '0;
  data_t       host_wdata = '0;
  logic        host_rvalid;
  data_t       rdata;
  logic        frame_ue;
  logic        ce;
  logic        ue;

  rp_cfg_table #(
      .DATA_W(DATA_W),
      .WORDS (WORDS),
      .IDX_W (2)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_frame_rd   (frame_rd),
      .i_frame_idx  (frame_idx),
      .i_host_we    (host_we),
      .i_host_rd    (host_rd),
      .i_host_idx   (host_idx),
      .i_host_wdata (host_wdata),
      .o_host_rvalid(host_rvalid),
      .o_data       (rdata),
      .o_frame_ue   (frame_ue),
      .o_ce         (ce),
      .o_ue         (ue)
  );

  int   checks = 0;
  int   failures = 0;
  int   cyc = -RESET_CYCLES - 1;  // last cycle run, 0 is the first cycle out of reset
  logic done = 1'b0;
  event cycle_done;

  assign o_done = done;
  assign o_checks = checks;
  assign o_failures = failures;

  task automatic fail(input string what);
    failures++;
    $display("FAIL width %0d cycle %0d: %s", DATA_W, cyc, what);
  endtask

  task automatic check_eq(input string what, input code_t got, input code_t exp);
    checks++;
    if (got !== exp) fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, exp));
  endtask

  // REFERENCE CODE
  // Extended Hamming code of the interface specification
  function automatic code_t ref_code(input data_t data);
    code_t check;
    int pos;
    check = '0;
    pos   = 2;
    for (int i = 0; i < DATA_W; i++) begin
      pos++;
      while ((pos & (pos - 1)) == 0) pos++;
      for (int j = 0; j < ECC_W - 1; j++) begin
        if (((pos >> j) & 1) != 0) check[j] ^= data[i];
      end
    end
    check[ECC_W-1] = (^data) ^ (^check);
    return code_t'(data) | (check << DATA_W);
  endfunction

  function automatic data_t random_data();
    data_t data;
    for (int j = 0; j < DATA_W; j += 32) data[j+:32] = $urandom();
    return data;
  endfunction

  // STORAGE BACKDOOR
  function automatic code_t stored(input int word);
    case (word)
      0: return u_dut.u_ram.g_word[0].u_word.word_r;
      1: return u_dut.u_ram.g_word[1].u_word.word_r;
      2: return u_dut.u_ram.g_word[2].u_word.word_r;
      default: return u_dut.u_ram.g_word[3].u_word.word_r;
    endcase
  endfunction

  task automatic flip_stored(input int word, input code_t flip);
    case (word)
      0: u_dut.u_ram.g_word[0].u_word.word_r ^= flip;
      1: u_dut.u_ram.g_word[1].u_word.word_r ^= flip;
      2: u_dut.u_ram.g_word[2].u_word.word_r ^= flip;
      default: u_dut.u_ram.g_word[3].u_word.word_r ^= flip;
    endcase
  endtask

  // MODEL STATE
  // Each word is its data and the bits flipped in its stored codeword.
  data_t model_data[WORDS] = '{default: '0};
  code_t model_flip[WORDS] = '{default: '0};
  int scrub_owed = 0;  // due scrubs not yet read
  int scrub_word = 0;  // next word of the background scrub
  int scrubs = 0;
  bit host_read_now = 1'b0;  // the corrector is the host's in this cycle
  int host_read_word = 0;
  bit expect_ce = 1'b0;
  bit expect_ue = 1'b0;

  // REQUESTS FOR THE NEXT CYCLE
  bit next_frame_rd = 1'b0;
  int next_frame_word = 0;
  bit next_host_rd = 1'b0;
  int next_host_word = 0;
  bit next_host_we = 1'b0;
  int next_write_word = 0;
  data_t next_write_data = '0;
  bit [WORDS-1:0] next_error = '0;  // plant one error in a clean word
  bit [WORDS-1:0] next_double = '0;  // make the word's error a double one

  // SCRUBS SEEN AT THE PORTS
  // A correction or detection reported after a cycle without a frame or host read is a scrub.
  // Its word is the one whose stored codeword changed, or -1 when none did.
  int seen_word[int];
  bit seen_corrected[int];

  // CYCLE
  // Requests are applied and the storage checked just after the falling edge, and the
  // combinational outputs sampled two time units later, before the rising edge.
  code_t read_code[WORDS];
  bit last_free = 1'b0;
  bit last_host_we = 1'b0;
  int last_write_word = 0;
  bit expect_rvalid;
  bit expect_frame_ue;
  bit expect_data_valid;
  data_t expect_data;

  function automatic int pick_clean_bit(input code_t flip);
    int position;
    do position = $urandom_range(CODE_W - 1); while (flip[position]);
    return position;
  endfunction

  task automatic check_cycle();
    check_eq("o_ce", ce, expect_ce);
    check_eq("o_ue", ue, expect_ue);
    for (int w = 0; w < WORDS; w++) begin
      check_eq($sformatf("stored word %0d", w), stored(w), ref_code(model_data[w]) ^ model_flip[w]);
    end

    if (last_free && (ce || ue)) begin
      int word;
      word = -1;
      if (ce) begin
        for (int w = 0; w < WORDS; w++) begin
          if (stored(w) !== read_code[w] && !(last_host_we && last_write_word == w)) word = w;
        end
      end
      seen_word[cyc-1]      = word;
      seen_corrected[cyc-1] = ce;
    end
  endtask

  task automatic plant_errors();
    for (int w = 0; w < WORDS; w++) begin
      code_t flip;
      flip = '0;
      if (next_error[w] && model_flip[w] == '0) flip[pick_clean_bit(model_flip[w])] = 1'b1;
      if (next_double[w]) begin
        for (int n = $countones(model_flip[w] ^ flip); n < 2; n++) begin
          int position;
          position = pick_clean_bit(model_flip[w] ^ flip);
          flip[position] = 1'b1;
        end
      end
      flip_stored(w, flip);
      model_flip[w] ^= flip;
      read_code[w] = stored(w);
    end
  endtask

  task automatic drive();
    frame_rd   = next_frame_rd;
    frame_idx  = 2'(next_frame_word);
    host_rd    = next_host_rd;
    host_we    = next_host_we;
    host_idx   = 2'(next_host_we ? next_write_word : next_host_word);
    host_wdata = next_write_data;
    if (next_host_rd && next_host_we) fail("testbench: host read and write in one cycle");
  endtask

  // Every 256 cycles the next word is due, and it is read in the first cycle without a frame
  // or host read. The first period starts with the first cycle out of reset.
  task automatic model_cycle();
    bit read;
    int word;
    int weight;
    if (next_frame_rd && host_read_now) fail("testbench: frame read in a host read cycle");
    if (cyc > 0 && cyc % SCRUB_PERIOD == 0) scrub_owed++;
    if (scrub_owed > 1) fail("testbench: a scrub came due while another was waiting");

    read = 1'b1;
    word = 0;
    if (next_frame_rd) begin
      word = next_frame_word;
    end else if (host_read_now) begin
      word = host_read_word;
    end else if (scrub_owed > 0) begin
      word = scrub_word;
      scrub_word = (scrub_word + 1) % WORDS;
      scrub_owed--;
      scrubs++;
    end else begin
      read = 1'b0;
    end
    weight            = $countones(model_flip[word]);

    expect_ce         = read && weight == 1;
    expect_ue         = read && weight == 2;
    expect_rvalid     = host_read_now;
    expect_frame_ue   = next_frame_rd && weight == 2;
    expect_data_valid = (next_frame_rd || host_read_now) && weight < 2;
    expect_data       = model_data[word];

    // The host write takes the write port, and otherwise the read writes its word back.
    if (next_host_we) begin
      model_data[next_write_word] = next_write_data;
      model_flip[next_write_word] = '0;
    end else if (read && weight == 1) begin
      model_flip[word] = '0;
    end

    last_free       = !next_frame_rd && !host_read_now;
    last_host_we    = next_host_we;
    last_write_word = next_write_word;
    host_read_now   = next_host_rd;
    host_read_word  = next_host_word;
  endtask

  task automatic check_outputs();
    check_eq("o_host_rvalid", host_rvalid, expect_rvalid);
    check_eq("o_frame_ue", frame_ue, expect_frame_ue);
    if (expect_data_valid) check_eq("o_data", rdata, expect_data);
  endtask

  initial begin
    forever begin
      @(negedge i_clk);
      #1;
      cyc++;
      if (cyc == 0) rst_n = 1'b1;
      if (cyc >= 0) begin
        check_cycle();
        plant_errors();
        drive();
        model_cycle();
        #2;
        check_outputs();
      end
      next_frame_rd = 1'b0;
      next_host_rd  = 1'b0;
      next_host_we  = 1'b0;
      next_error    = '0;
      next_double   = '0;
      ->cycle_done;
    end
  end

  // REQUESTS
  // at(c) waits until the requests that follow it apply to cycle c.
  task automatic at(input int c);
    if (cyc >= c) fail($sformatf("testbench: cycle %0d is already past", c));
    while (cyc < c - 1) @(cycle_done);
  endtask

  task automatic frame_read(input int word);
    next_frame_rd   = 1'b1;
    next_frame_word = word;
  endtask

  task automatic host_read(input int word);
    next_host_rd   = 1'b1;
    next_host_word = word;
  endtask

  task automatic host_write(input int word, input data_t data);
    next_host_we    = 1'b1;
    next_write_word = word;
    next_write_data = data;
  endtask

  task automatic expect_scrub(input int c, input int word, input bit corrected);
    checks++;
    if (!seen_word.exists(c)) begin
      fail($sformatf("no scrub seen in cycle %0d (word %0d expected)", c, word));
    end else if (seen_word[c] != word || seen_corrected[c] != corrected) begin
      fail($sformatf(
           "scrub in cycle %0d: word %0d corrected %0d, expected word %0d corrected %0d",
           c,
           seen_word[c],
           seen_corrected[c],
           word,
           corrected
           ));
    end
  endtask

  // TESTS
  // The n-th slot is cycle 256n, and the n-th scrub reads word (n-1) mod 4.
  task automatic test_quiet_order();
    at(10);
    next_error = '1;
    at(600);
    next_error[0] = 1'b1;
    at(1300);
    expect_scrub(256, 0, 1);
    expect_scrub(512, 1, 1);
    expect_scrub(768, 2, 1);
    expect_scrub(1024, 3, 1);
    expect_scrub(1280, 0, 1);
    check_eq("quiet: ports saw only the five scrubs", seen_word.num(), 5);
  endtask

  // Slot 6 (word 1): a frame read in the due cycle moves the scrub to the next cycle.
  // Slot 7 (word 2): a frame reads all four words across the due cycle. The scrub follows it
  // and still reads word 2, which the frame read had corrected and which has a new error.
  task automatic test_frame_reads_delay();
    at(1500);
    next_error = '1;
    at(1536);
    frame_read(3);
    at(1540);
    expect_scrub(1537, 1, 1);

    at(1780);
    next_error = '1;
    for (int c = 1790; c < 1794; c++) begin
      at(c);
      frame_read(c - 1790);
    end
    at(1794);
    next_error[2] = 1'b1;
    at(1800);
    expect_scrub(1794, 2, 1);
  endtask

  // Slot 8 (word 3): host read, frame read and host read in turn from the due cycle
  task automatic test_host_reads_delay();
    at(2030);
    next_error = '1;
    at(2047);
    host_read(0);
    at(2049);
    frame_read(1);
    host_read(2);
    at(2060);
    expect_scrub(2051, 3, 1);
  endtask

  // Slot 9 (word 0) waits 36 cycles behind reads of the other words. The scrub is not
  // skipped, and slot 10 (word 1) still falls 256 cycles after slot 9.
  task automatic test_long_delay();
    at(2290);
    next_error = '1;
    for (int c = 2300; c < 2340; c++) begin
      at(c);
      next_error = 4'b1110;
      if (c == 2309 || c == 2319) host_read(1 + c % 3);
      if (c != 2310 && c != 2320) frame_read(1 + c % 3);
    end
    at(2345);
    expect_scrub(2340, 0, 1);
    at(2550);
    next_error[1] = 1'b1;
    at(2570);
    expect_scrub(2560, 1, 1);
  endtask

  // Slot 11 (word 2): frame and host reads of words 2 and 3 between slots leave the pointer
  task automatic test_reads_keep_pointer();
    for (int c = 2600; c < 2790; c += 10) begin
      at(c);
      next_error[3:2] = 2'b11;
      if ((c / 10) % 3 == 0) host_read(2);
      else frame_read(2 + (c / 10) % 2);
    end
    at(2800);
    next_error[2] = 1'b1;
    at(2830);
    expect_scrub(2816, 2, 1);
  endtask

  // Slot 12 (word 3): a host write to the scrubbed word takes the write port and its data
  // stays. Slot 13 (word 0): a host write to word 2 drops the write-back, and the error of
  // word 0 is found and counted again in slot 17. Slot 14 (word 1) finds a double error,
  // which is counted and kept, and slot 15 (word 2) corrects as usual.
  task automatic test_write_port_and_double();
    at(3060);
    next_error[3] = 1'b1;
    at(3072);
    host_write(3, random_data());
    at(3300);
    next_error[0] = 1'b1;
    at(3328);
    host_write(2, random_data());
    at(3500);
    next_double[1] = 1'b1;
    at(3600);
    host_write(1, random_data());
    at(3800);
    next_error[2] = 1'b1;
    at(4360);
    expect_scrub(3072, -1, 1);
    expect_scrub(3328, -1, 1);
    expect_scrub(3584, -1, 0);
    expect_scrub(3840, 2, 1);
    expect_scrub(4352, 0, 1);
    check_eq("model scrubs by slot 17", scrubs, 17);
  endtask

  // Frame and host reads, host writes and single errors at random for 16 slots. Words are
  // kept in error so that most scrubs show at the ports.
  task automatic test_random();
    int seen_before;
    seen_before = seen_word.num();
    for (int c = RANDOM_FIRST; c < RANDOM_LAST; c++) begin
      int draw;
      at(c);
      draw = $urandom_range(99);
      for (int w = 0; w < WORDS; w++) next_error[w] = ($urandom_range(1) == 0);
      if ($urandom_range(499) == 0) next_double[$urandom_range(WORDS-1)] = 1'b1;
      if (draw < 30 && !host_read_now) begin
        frame_read($urandom_range(WORDS - 1));
      end else if (draw < 40) begin
        host_read($urandom_range(WORDS - 1));
      end else if (draw < 44) begin
        host_write($urandom_range(WORDS - 1), random_data());
      end
    end
    at(LAST_CYCLE);
    check_eq("model scrubs by the end", scrubs, LAST_CYCLE / SCRUB_PERIOD);
    checks++;
    if (seen_word.num() - seen_before < RANDOM_SLOTS / 2)
      fail($sformatf("random: only %0d scrubs seen at the ports", seen_word.num() - seen_before));
  endtask

  initial begin
    void'($urandom(SEED));
    test_quiet_order();
    test_frame_reads_delay();
    test_host_reads_delay();
    test_long_delay();
    test_reads_keep_pointer();
    test_write_port_and_double();
    test_random();
    $display("width %0d: %0d scrubs, %0d seen at the ports, %0d checks, %0d failed", DATA_W,
             scrubs, seen_word.num(), checks, failures);
    done = 1'b1;
  end

endmodule

module tb_cfg_table;

  localparam int TABLES = 2;
  localparam int WATCHDOG_CYCLES = 20000;

  logic clk;
  logic [TABLES-1:0] done;
  int checks[TABLES];
  int failures[TABLES];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Gain table width
  tb_cfg_table_width #(
      .DATA_W(144),
      .SEED  (32'h0000_0144)
  ) u_gain (
      .i_clk     (clk),
      .o_done    (done[0]),
      .o_checks  (checks[0]),
      .o_failures(failures[0])
  );

  // Golden frame table width
  tb_cfg_table_width #(
      .DATA_W(160),
      .SEED  (32'h0000_0160)
  ) u_golden (
      .i_clk     (clk),
      .o_done    (done[1]),
      .o_checks  (checks[1]),
      .o_failures(failures[1])
  );

  // WATCHDOG
  // A count of cycles, about twice the length of the test
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_cfg_table cycle watchdog at cycle %0d", WATCHDOG_CYCLES);
    $fatal(1, "tb_cfg_table cycle watchdog");
  end

  initial begin
    #1;
    wait (&done);
    if (failures[0] == 0 && failures[1] == 0 && checks[0] > 0 && checks[1] > 0) begin
      $display("PASS tb_cfg_table (%0d checks)", checks[0] + checks[1]);
      $finish;
    end else begin
      $display("FAIL tb_cfg_table (%0d of %0d checks failed)", failures[0] + failures[1],
               checks[0] + checks[1]);
      $fatal(1, "tb_cfg_table failed");
    end
  end

endmodule
