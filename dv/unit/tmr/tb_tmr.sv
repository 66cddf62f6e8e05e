module tb_tmr_width #(
    parameter int WIDTH = 8,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0,
    parameter int unsigned SEED = 1
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_checks,
    output int   o_failures
);

  logic rst_n = 1'b0;
  logic en = 1'b0;
  logic [WIDTH-1:0] d = '0;
  logic [WIDTH-1:0] q;
  logic [2:0][WIDTH-1:0] copy;
  logic mismatch;
  logic [WIDTH-1:0] expected = '0;
  int unsigned rng_state = SEED;
  int checks = 0;
  int failures = 0;
  logic done = 1'b0;

  assign o_done = done;
  assign o_checks = checks;
  assign o_failures = failures;

  rp_tmr_reg #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_dut (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_en(en),
      .i_d(d),
      .o_q(q),
      .o_copy(copy),
      .o_mismatch(mismatch)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [63:0] word;
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    word = {rng_state, ~rng_state};
    return word[WIDTH-1:0];
  endfunction

  function automatic void check(bit ok, string label);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= 20)
        $display(
            "MISMATCH WIDTH=%0d %s: o_q %h o_copy %h o_mismatch %b, expected %h",
            WIDTH,
            label,
            q,
            copy,
            mismatch,
            expected
        );
    end
  endfunction

  // Sampled mid-cycle, away from both the edge and the inputs
  task automatic check_clean(string label);
    check(q === expected, {label, " o_q"});
    check(copy[0] === expected && copy[1] === expected && copy[2] === expected, {label, " copies"});
    check(mismatch === 1'b0, {label, " o_mismatch low"});
  endtask

  // A force expression may not name an automatic variable, so the value is staged here
  logic [WIDTH-1:0] forced_value;

  task automatic force_copy(int index, logic [WIDTH-1:0] value);
    forced_value = value;
    case (index)
      0: force u_dut.copy0_r = forced_value;
      1: force u_dut.copy1_r = forced_value;
      default: force u_dut.copy2_r = forced_value;
    endcase
  endtask

  task automatic release_copy(int index);
    case (index)
      0: release u_dut.copy0_r;
      1: release u_dut.copy1_r;
      default: release u_dut.copy2_r;
    endcase
  endtask

  // One copy upset in the middle of a cycle, with or without a load at the next edge
  task automatic single_upset(int index, logic [WIDTH-1:0] mask, bit load);
    logic [WIDTH-1:0] upset;
    string label;
    label = $sformatf("copy %0d mask %h load %0d", index, mask, load);
    upset = expected ^ mask;
    @(negedge i_clk);
    en = load;
    d  = random_word();
    force_copy(index, upset);
    #1;
    check(q === expected, {label, " o_q unchanged while upset"});
    check(copy[index] === upset, {label, " upset visible on o_copy"});
    check(mismatch === 1'b1, {label, " o_mismatch raised"});
    release_copy(index);
    #1;
    check(copy[index] === upset, {label, " upset held after release"});
    check(q === expected, {label, " o_q unchanged after release"});
    check(mismatch === 1'b1, {label, " o_mismatch held after release"});
    if (load) expected = d;
    @(negedge i_clk);
    en = 1'b0;
    check(q === expected, {label, " o_q after edge"});
    check(copy[0] === expected && copy[1] === expected && copy[2] === expected, {
          label, " copies agree after edge"});
    check(mismatch === 1'b0, {label, " o_mismatch low after edge"});
    @(negedge i_clk);
    check_clean({label, " next cycle"});
  endtask

  // Two copies upset the same way outvote the third
  task automatic double_upset(int first, int second, logic [WIDTH-1:0] mask);
    logic [WIDTH-1:0] upset;
    string label;
    label = $sformatf("copies %0d,%0d mask %h", first, second, mask);
    upset = expected ^ mask;
    @(negedge i_clk);
    en = 1'b0;
    force_copy(first, upset);
    force_copy(second, upset);
    #1;
    check(q === upset, {label, " o_q follows two copies"});
    check(mismatch === 1'b1, {label, " o_mismatch raised"});
    release_copy(first);
    release_copy(second);
    expected = upset;
    @(negedge i_clk);
    check(q === expected, {label, " o_q after edge"});
    check(copy[0] === expected && copy[1] === expected && copy[2] === expected, {
          label, " copies settle on the upset value"});
    @(negedge i_clk);
    check_clean({label, " next cycle"});
  endtask

  initial begin
    logic [WIDTH-1:0] mask;

    // RESET
    en = 1'b1;
    d  = random_word();
    repeat (2) @(negedge i_clk);
    expected = RESET_VALUE;
    check_clean("reset with load requested");
    en = 1'b0;
    @(negedge i_clk);
    check_clean("reset");
    rst_n = 1'b1;
    @(negedge i_clk);
    check_clean("after reset");

    // LOAD AND HOLD
    for (int i = 0; i < 40; i++) begin
      en = (i % 3) != 1;
      d  = (i == 0) ? '1 : (i == 1) ? '0 : random_word();
      if (en) expected = d;
      @(negedge i_clk);
      check_clean($sformatf("load/hold %0d en %0d", i, en));
    end
    en = 1'b0;
    for (int i = 0; i < 5; i++) begin
      d = ~expected;
      @(negedge i_clk);
      check_clean($sformatf("hold %0d", i));
    end

    // SINGLE UPSETS
    for (int index = 0; index < 3; index++) begin
      for (int b = 0; b < WIDTH; b++) single_upset(index, WIDTH'(1) << b, 1'b0);
      single_upset(index, '1, 1'b0);
      for (int i = 0; i < 6; i++) begin
        mask = random_word();
        if (mask == '0) mask = '1;
        single_upset(index, mask, i[0]);
      end
    end

    // DOUBLE UPSETS
    double_upset(0, 1, '1);
    double_upset(1, 2, WIDTH'(1));
    double_upset(0, 2, WIDTH'(1) << (WIDTH - 1));

    // RESET AGAIN
    @(negedge i_clk);
    rst_n = 1'b0;
    expected = RESET_VALUE;
    @(negedge i_clk);
    check_clean("second reset");
    rst_n = 1'b1;
    done  = 1'b1;
  end

endmodule

module tb_tmr;

  localparam int MAX_CYCLES = 5000;

  logic clk = 1'b0;
  logic [2:0] done;
  int checks[3];
  int failures[3];
  int cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  tb_tmr_width #(
      .WIDTH(8),
      .RESET_VALUE(8'hA5),
      .SEED(32'h0000_7A11)
  ) u_wide (
      .i_clk(clk),
      .o_done(done[0]),
      .o_checks(checks[0]),
      .o_failures(failures[0])
  );

  tb_tmr_width #(
      .WIDTH(1),
      .RESET_VALUE(1'b1),
      .SEED(32'h0000_0B17)
  ) u_bit (
      .i_clk(clk),
      .o_done(done[1]),
      .o_checks(checks[1]),
      .o_failures(failures[1])
  );

  tb_rst_sync u_rst_sync (
      .i_clk(clk),
      .o_done(done[2]),
      .o_checks(checks[2]),
      .o_failures(failures[2])
  );

  initial begin
    while (done !== 3'b111 && cycle < MAX_CYCLES) @(negedge clk);
    if (done !== 3'b111) begin
      $display("FAIL: watchdog expired after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
    $display("%0d passed, %0d failed", checks.sum() - failures.sum(), failures.sum());
    if (failures.sum() != 0 || checks[0] == 0 || checks[1] == 0 || checks[2] == 0) begin
      $display("FAIL");
      $fatal(1, "tb_tmr failed");
    end
    $display("PASS");
    $finish;
  end

endmodule
