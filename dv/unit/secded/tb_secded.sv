module tb_secded_width #(
    parameter int DATA_W = 57,
    parameter int unsigned SEED = 1
) (
    output logic o_done,
    output int   o_checks,
    output int   o_failures
);

  // Hamming bits from the code definition, independent of rp_pkg
  function automatic int hamming_bits();
    int r;
    r = 0;
    while ((1 << r) < DATA_W + r + 1) r++;
    return r;
  endfunction

  localparam int R = hamming_bits();
  localparam int ECC_W = R + 1;
  localparam int CODE_W = DATA_W + ECC_W;
  localparam int RANDOM_WORDS = 8;
  localparam int MAX_REPORTS = 12;

  logic [DATA_W-1:0] data;
  logic [ECC_W-1:0] check_bits;
  logic [CODE_W-1:0] error;
  logic [DATA_W-1:0] dec_data;
  logic dec_single;
  logic dec_double;
  logic [CODE_W-1:0] dec_fix_mask;
  logic [DATA_W-1:0] dec_in_data;
  logic [ECC_W-1:0] dec_in_check;

  int checks = 0;
  int failures = 0;
  logic done = 1'b0;
  int unsigned rng_state = SEED;
  int position[DATA_W];  // Hamming position of each data bit

  assign o_done = done;
  assign o_checks = checks;
  assign o_failures = failures;

  assign dec_in_data = data ^ error[DATA_W-1:0];
  assign dec_in_check = check_bits ^ error[CODE_W-1:DATA_W];

  rp_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data (data),
      .o_check(check_bits)
  );

  rp_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_data(dec_in_data),
      .i_check(dec_in_check),
      .o_data(dec_data),
      .o_single(dec_single),
      .o_double(dec_double),
      .o_fix_mask(dec_fix_mask)
  );

  // REFERENCE ENCODER
  function automatic logic [ECC_W-1:0] model_check(logic [DATA_W-1:0] word);
    logic [ECC_W-1:0] c;
    c = '0;
    for (int j = 0; j < R; j++) begin
      for (int i = 0; i < DATA_W; i++) if (position[i][j]) c[j] ^= word[i];
    end
    c[R] = ^word ^ ^c[R-1:0];
    return c;
  endfunction

  // Codeword bit index of a Hamming position, -1 for none
  function automatic int bit_at(int hamming_position);
    for (int j = 0; j < R; j++) if (hamming_position == (1 << j)) return DATA_W + j;
    for (int i = 0; i < DATA_W; i++) if (position[i] == hamming_position) return i;
    return -1;
  endfunction

  function automatic logic [DATA_W-1:0] random_word();
    logic [DATA_W-1:0] word;
    for (int i = 0; i < DATA_W; i += 32) begin
      rng_state ^= rng_state << 13;
      rng_state ^= rng_state >> 17;
      rng_state ^= rng_state << 5;
      for (int b = 0; b < 32 && i + b < DATA_W; b++) word[i+b] = rng_state[b];
    end
    return word;
  endfunction

  function automatic void fail(string label);
    failures++;
    if (failures <= MAX_REPORTS)
      $display(
          {
            "MISMATCH DATA_W=%0d %s: data %h check %h error %h -> o_data %h o_single %b ",
            "o_double %b o_fix_mask %h"
          },
          DATA_W,
          label,
          data,
          check_bits,
          error,
          dec_data,
          dec_single,
          dec_double,
          dec_fix_mask
      );
  endfunction

  // DECODER CHECKS
  task automatic expect_clean(string label);
    error = '0;
    #1;
    checks++;
    if (dec_data !== data || dec_single !== 1'b0 || dec_double !== 1'b0 || dec_fix_mask !== '0)
      fail({label, " clean word"});
  endtask

  task automatic expect_single(int flipped);
    error = '0;
    error[flipped] = 1'b1;
    #1;
    checks++;
    if (dec_data !== data || dec_single !== 1'b1 || dec_double !== 1'b0 || dec_fix_mask !== error)
      fail($sformatf("single flip of bit %0d", flipped));
  endtask

  task automatic expect_double(logic [CODE_W-1:0] pattern, string label);
    error = pattern;
    #1;
    checks++;
    if (dec_double !== 1'b1 || dec_single !== 1'b0 || dec_fix_mask !== '0) fail(label);
  endtask

  task automatic check_word(logic [DATA_W-1:0] word, bit with_pairs, bit with_triples);
    logic [CODE_W-1:0] pattern;
    int first, second, third;
    data  = word;
    error = '0;
    #1;
    checks++;
    if (check_bits !== model_check(word))
      fail($sformatf("encoder against reference %h", model_check(word)));
    expect_clean("encoded");

    for (int b = 0; b < CODE_W; b++) expect_single(b);

    if (with_pairs)
      for (int a = 0; a < CODE_W; a++)
        for (int b = a + 1; b < CODE_W; b++) begin
          pattern = '0;
          pattern[a] = 1'b1;
          pattern[b] = 1'b1;
          expect_double(pattern, $sformatf("double flip of bits %0d and %0d", a, b));
        end

    // Three flips whose syndrome names no position of the code are uncorrectable
    if (with_triples)
      for (int syndrome = DATA_W + R + 1; syndrome < (1 << R); syndrome++) begin
        first  = DATA_W - 1;
        second = -1;
        third  = -1;
        for (int i = 0; i < DATA_W - 1 && third < 0; i++) begin
          third = bit_at(syndrome ^ position[first] ^ position[i]);
          if (third == first || third == i) third = -1;
          if (third >= 0) second = i;
        end
        if (third < 0) begin
          checks++;
          fail($sformatf("no triple found for syndrome %0d", syndrome));
        end else begin
          pattern = '0;
          pattern[first] = 1'b1;
          pattern[second] = 1'b1;
          pattern[third] = 1'b1;
          expect_double(
              pattern, $sformatf(
              "triple flip of bits %0d, %0d, %0d (syndrome %0d)", first, second, third, syndrome));
        end
      end
  endtask

  initial begin
    logic [DATA_W-1:0] word;
    int next;

    // positions 3, 5, 6, 7, 9, ... skip the powers of two
    next = 3;
    for (int i = 0; i < DATA_W; i++) begin
      while ((next & (next - 1)) == 0) next++;
      position[i] = next;
      next++;
    end

    checks++;
    if (rp_pkg::ecc_width(DATA_W) != ECC_W) begin
      failures++;
      $display("MISMATCH DATA_W=%0d: ecc_width %0d, expected %0d", DATA_W, rp_pkg::ecc_width(DATA_W
               ), ECC_W);
    end

    // zero word is a codeword
    data  = '0;
    error = '0;
    #1;
    checks++;
    if (check_bits !== '0) fail("zero word check bits");

    check_word('0, 1'b1, 1'b1);
    check_word('1, 1'b1, 1'b1);
    for (int i = 0; i < DATA_W; i++) begin
      word = '0;
      word[i] = 1'b1;
      check_word(word, 1'b1, 1'b0);
    end
    for (int i = 0; i < RANDOM_WORDS; i++) check_word(random_word(), 1'b1, i < 2);

    // encoder against the reference on more random data
    for (int i = 0; i < 2000; i++) begin
      data = random_word();
      #1;
      checks++;
      if (check_bits !== model_check(data)) fail("encoder against reference");
    end

    $display("DATA_W=%0d: %0d checks, %0d failures", DATA_W, checks, failures);
    done = 1'b1;
  end

endmodule

module tb_secded;

  localparam int WIDTHS = 5;
  localparam longint MAX_TIME = 64'd50_000_000;

  logic [WIDTHS-1:0] done;
  int checks[WIDTHS];
  int failures[WIDTHS];
  int total_checks;
  int total_failures;

  tb_secded_width #(
      .DATA_W(57),
      .SEED  (32'h0000_0057)
  ) u_sched (
      .o_done(done[0]),
      .o_checks(checks[0]),
      .o_failures(failures[0])
  );

  tb_secded_width #(
      .DATA_W(48),
      .SEED  (32'h0000_0048)
  ) u_weight (
      .o_done(done[1]),
      .o_checks(checks[1]),
      .o_failures(failures[1])
  );

  tb_secded_width #(
      .DATA_W(53),
      .SEED  (32'h0000_0053)
  ) u_weight_ctrl (
      .o_done(done[4]),
      .o_checks(checks[4]),
      .o_failures(failures[4])
  );

  tb_secded_width #(
      .DATA_W(144),
      .SEED  (32'h0000_0144)
  ) u_gain (
      .o_done(done[2]),
      .o_checks(checks[2]),
      .o_failures(failures[2])
  );

  tb_secded_width #(
      .DATA_W(160),
      .SEED  (32'h0000_0160)
  ) u_wide (
      .o_done(done[3]),
      .o_checks(checks[3]),
      .o_failures(failures[3])
  );

  initial begin
    #(MAX_TIME);
    $display("FAIL: watchdog expired at time %0t", $time);
    $fatal(1, "watchdog");
  end

  initial begin
    #1;
    wait (&done);
    total_checks   = 0;
    total_failures = 0;
    for (int i = 0; i < WIDTHS; i++) begin
      total_checks += checks[i];
      total_failures += failures[i];
    end
    $display("%0d passed, %0d failed", total_checks - total_failures, total_failures);
    if (total_failures != 0 || checks[0] == 0 || checks[1] == 0 || checks[2] == 0 ||
        checks[3] == 0 || checks[4] == 0) begin
      $display("FAIL");
      $fatal(1, "tb_secded failed");
    end
    $display("PASS");
    $finish;
  end

endmodule
