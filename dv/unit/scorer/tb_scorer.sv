module tb_scorer;

  import rp_pkg::*;
  import rp_reg_pkg::*;

  localparam int DEC_LAT = 21;  // frame in the scorer to its decision
  localparam int RANDOM_FRAMES = 600;

  logic                clk;
  logic                rst_n;
  logic                soft_reset;
  logic                frame_valid;
  latent_frame_t       frame;
  logic                latent_signed;
  logic                reg_wr;
  reg_addr_t           reg_addr;
  reg_data_t           reg_wdata;
  reg_data_t           reg_rdata;
  logic                reg_rhit;
  logic                dec_valid;
  logic                dec_trigger;
  logic                dec_pass;
  logic          [7:0] dec_score;
  tag_t                dec_tag;
  frame_flags_t        dec_flags;
  logic                tmr_mismatch;

  rp_scorer u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_soft_reset   (soft_reset),
      .i_frame_valid  (frame_valid),
      .i_frame        (frame),
      .i_latent_signed(latent_signed),
      .i_reg_wr       (reg_wr),
      .i_reg_addr     (reg_addr),
      .i_reg_wdata    (reg_wdata),
      .o_reg_rdata    (reg_rdata),
      .o_reg_rhit     (reg_rhit),
      .o_dec_valid    (dec_valid),
      .o_dec_trigger  (dec_trigger),
      .o_dec_pass     (dec_pass),
      .o_dec_score    (dec_score),
      .o_dec_tag      (dec_tag),
      .o_dec_flags    (dec_flags),
      .o_tmr_mismatch (tmr_mismatch)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // MODEL
  // Score, pass, prescale phase and trigger bit written from the specification.
  typedef struct {
    int           cycle;
    logic         trigger;
    logic         pass;
    logic [7:0]   score;
    tag_t         tag;
    frame_flags_t flags;
  } decision_t;

  logic      [7:0] mean_m         [LATENTS];
  logic      [7:0] weight_m       [LATENTS];
  int              shift_m;
  int              threshold_m;
  int              prescale_m;
  int              prescale_cnt_m;
  decision_t       expected       [      $];
  int              cycle = 0;
  int              errors = 0;
  int              decisions = 0;
  int              triggers = 0;
  int              saturated = 0;
  int              mid_scores = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 30) $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  function automatic int latent_value(input logic [7:0] b, input bit is_signed);
    return is_signed ? int'($signed(b)) : int'(b);
  endfunction

  function automatic logic [7:0] model_score(input logic [LATENTS-1:0][7:0] z, input bit is_signed);
    longint sum = 0;
    longint shifted;
    for (int i = 0; i < LATENTS; i++) begin
      longint d = longint'(latent_value(
          z[i], is_signed
      )) - longint'(latent_value(
          mean_m[i], is_signed
      ));
      sum += longint'(weight_m[i]) * d * d;
    end
    shifted = sum >>> shift_m;
    return (shifted > 255) ? 8'd255 : 8'(shifted);
  endfunction

  // The decision is queued when the frame enters, in frame order, so the prescale phase of
  // the model moves exactly once per front-end frame.
  function automatic decision_t model_decision(input latent_frame_t f, input bit is_signed,
                                               input int now);
    decision_t d;
    logic      passes;
    d.cycle   = now + DEC_LAT;
    d.score   = model_score(f.latent, is_signed);
    passes    = (int'(d.score) > threshold_m);
    d.pass    = passes && !f.flags.selftest;
    d.trigger = passes && !f.flags.selftest && !f.flags.invalid && (prescale_cnt_m == 0);
    d.tag     = f.tag;
    d.flags   = f.flags;
    if (!f.flags.selftest) begin
      prescale_cnt_m++;
      if (prescale_cnt_m >= prescale_m) prescale_cnt_m = 0;
    end
    return d;
  endfunction

  // CYCLE AND CHECKS
  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (rst_n) begin
      while (expected.size() > 0 && expected[0].cycle < cycle) begin
        fail($sformatf("decision for tag %0d overdue", expected[0].tag));
        void'(expected.pop_front());
      end
      if (expected.size() > 0 && expected[0].cycle == cycle) begin
        decision_t d;
        d = expected.pop_front();
        decisions++;
        if (!dec_valid) begin
          fail($sformatf("decision for tag %0d missing", d.tag));
        end else if (dec_trigger !== d.trigger || dec_pass !== d.pass || dec_score !== d.score ||
                     dec_tag !== d.tag || dec_flags !== d.flags) begin
          fail($sformatf(
               "tag %0d: trigger %0b pass %0b score %0d flags %b, expected %0b %0b %0d %b",
               dec_tag,
               dec_trigger,
               dec_pass,
               dec_score,
               dec_flags,
               d.trigger,
               d.pass,
               d.score,
               d.flags
               ));
        end
        if (d.trigger) triggers++;
        if (d.score == 8'd255) saturated++;
        else if (d.score > 0) mid_scores++;
      end else if (dec_valid) begin
        fail($sformatf("unexpected decision for tag %0d", dec_tag));
      end
      if (tmr_mismatch) fail("copies disagree without an upset");
    end else if (dec_valid) begin
      fail("decision during reset");
    end
  end

  // DRIVERS
  task automatic tick();
    @(posedge clk);
    #1;
    frame_valid = 1'b0;
    frame       = latent_frame_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    reg_wr      = 1'b0;
    reg_addr    = reg_addr_t'($urandom());
    reg_wdata   = reg_data_t'($urandom());
    soft_reset  = 1'b0;
  endtask

  task automatic write_reg(input reg_addr_t addr, input reg_data_t data);
    tick();
    reg_wr    = 1'b1;
    reg_addr  = addr;
    reg_wdata = data;
  endtask

  task automatic write_config();
    for (int i = 0; i < LATENTS; i++) begin
      write_reg(ADDR_SCORE_MEAN_FIRST + reg_addr_t'(i), mean_m[i]);
      write_reg(ADDR_SCORE_WEIGHT_FIRST + reg_addr_t'(i), weight_m[i]);
    end
    // Bits above 4 of the shift register are not kept.
    write_reg(ADDR_SCORE_SHIFT, reg_data_t'(shift_m) | 8'hE0);
    write_reg(ADDR_THRESHOLD, reg_data_t'(threshold_m));
    write_reg(ADDR_PRESCALE, reg_data_t'(prescale_m));
    tick();
  endtask

  // The scorer answers from a read register in the cycle after the address, so a read
  // presents the address for one clock edge and checks the answer after it.
  task automatic check_read(input reg_addr_t addr, input logic hit, input reg_data_t data);
    reg_addr = addr;
    tick();
    if (reg_rhit !== hit || (hit && reg_rdata !== data)) begin
      fail($sformatf(
           "read %h: hit %0b data %h, expected %0b %h", addr, reg_rhit, reg_rdata, hit, data));
    end
  endtask

  task automatic check_config();
    tick();
    for (int i = 0; i < LATENTS; i++) begin
      check_read(ADDR_SCORE_MEAN_FIRST + reg_addr_t'(i), 1'b1, mean_m[i]);
      check_read(ADDR_SCORE_WEIGHT_FIRST + reg_addr_t'(i), 1'b1, weight_m[i]);
    end
    check_read(ADDR_SCORE_SHIFT, 1'b1, reg_data_t'(shift_m));
    check_read(ADDR_THRESHOLD, 1'b1, reg_data_t'(threshold_m));
    check_read(ADDR_PRESCALE, 1'b1, reg_data_t'(prescale_m));
    check_read(ADDR_RAW_STATUS, 1'b0, '0);
    check_read(ADDR_CNT_TRIGGERS, 1'b0, '0);
    check_read(16'h00FF, 1'b0, '0);
    check_read(16'h0200, 1'b0, '0);
  endtask

  task automatic send(input latent_frame_t f, input bit is_signed);
    tick();
    frame_valid   = 1'b1;
    frame         = f;
    latent_signed = is_signed;
    expected.push_back(model_decision(f, is_signed, cycle));
  endtask

  task automatic drain();
    while (expected.size() > 0) tick();
    repeat (3) tick();
  endtask

  task automatic gap(input int cycles);
    repeat (cycles) tick();
  endtask

  function automatic latent_frame_t random_frame(input int tag);
    latent_frame_t f;
    f.tag   = tag_t'(tag);
    f.flags = '0;
    for (int i = 0; i < LATENTS; i++) f.latent[i] = 8'($urandom());
    if ($urandom_range(9) == 0) f.flags.invalid = 1'b1;
    if ($urandom_range(9) == 0) f.flags.ecc = 1'b1;
    if ($urandom_range(9) == 0) f.flags.tag_gap = 1'b1;
    if ($urandom_range(14) == 0) f.flags.selftest = 1'b1;
    return f;
  endfunction

  task automatic random_config();
    for (int i = 0; i < LATENTS; i++) begin
      mean_m[i]   = 8'($urandom());
      weight_m[i] = ($urandom_range(7) == 0) ? 8'd255 : 8'($urandom());
    end
    shift_m     = ($urandom_range(4) == 0) ? $urandom_range(31) : $urandom_range(14, 20);
    threshold_m = $urandom_range(255);
    prescale_m  = ($urandom_range(3) == 0) ? $urandom_range(255) : $urandom_range(4);
  endtask

  task automatic reset_model();
    for (int i = 0; i < LATENTS; i++) begin
      mean_m[i]   = '0;
      weight_m[i] = '0;
    end
    shift_m        = 0;
    threshold_m    = 0;
    prescale_m     = 0;
    prescale_cnt_m = 0;
    expected.delete();
  endtask

  // PRESCALE SEQUENCE
  // Pass (P), fail (F), self-test (S) and invalid (I) frames with the trigger bits worked out
  // by hand from the rules, not from the model.
  task automatic prescale_sequence(input int prescale, input string kinds, input string bits);
    int first_tag = 100;
    for (int i = 0; i < LATENTS; i++) begin
      mean_m[i]   = '0;
      weight_m[i] = 8'd1;
    end
    shift_m     = 0;
    threshold_m = 100;
    prescale_m  = prescale;
    write_config();
    tick();
    soft_reset     = 1'b1;
    prescale_cnt_m = 0;
    gap(2);
    for (int n = 0; n < kinds.len(); n++) begin
      latent_frame_t f = '0;
      f.tag = tag_t'(first_tag + n);
      case (kinds[n])
        "P":     f.latent[3] = 8'd20;
        "S": begin
          f.latent[3]      = 8'd20;
          f.flags.selftest = 1'b1;
        end
        "I": begin
          f.latent[3]     = 8'd20;
          f.flags.invalid = 1'b1;
        end
        default: ;
      endcase
      send(f, 1'b0);
      if (expected[$].trigger !== (bits[n] == "T")) begin
        fail($sformatf("model and hand disagree on frame %0d of %s", n, kinds));
      end
      gap(15);
    end
    drain();
  endtask

  // STIMULUS
  initial begin
    void'($urandom(32'd4242));
    rst_n         = 1'b0;
    soft_reset    = 1'b0;
    frame_valid   = 1'b0;
    frame         = '0;
    latent_signed = 1'b0;
    reg_wr        = 1'b0;
    reg_addr      = '0;
    reg_wdata     = '0;
    reset_model();
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // a frame and a read in the first cycle after reset
    frame_valid = 1'b1;
    frame       = random_frame(7);
    frame.flags = '0;
    expected.push_back(model_decision(frame, 1'b0, cycle));
    check_read(ADDR_THRESHOLD, 1'b1, 8'h00);
    drain();

    // threshold and prescale
    prescale_sequence(3, "PPPPFPPPSPIP", "T..T..T.....");
    prescale_sequence(1, "PFPSPIP", "T.T.T.T");
    prescale_sequence(0, "PPFP", "TT.T");
    prescale_sequence(2, "FPPPPFP", "..T.T.T");

    // random frames, configurations and spacing
    for (int n = 0; n < RANDOM_FRAMES; n++) begin
      if (n % 25 == 0) begin
        drain();
        random_config();
        write_config();
        check_config();
      end
      send(random_frame(n), 1'($urandom()));
      gap(($urandom_range(2) == 0) ? 15 : 15 + $urandom_range(20));
    end
    drain();

    // soft reset in traffic: decisions not yet shown are dropped and the prescale restarts
    for (int k = 0; k < 20; k++) begin
      int at;
      at = $urandom_range(40);
      for (int n = 0; n < 4; n++) begin
        send(random_frame(200 + n), 1'b0);
        gap(15);
      end
      gap(at);
      tick();
      soft_reset = 1'b1;
      while (expected.size() > 0 && expected[$].cycle > cycle) void'(expected.pop_back());
      prescale_cnt_m = 0;
      if ($urandom_range(1) == 0) begin
        frame_valid = 1'b1;
        frame       = random_frame(250);
      end
      for (int n = 0; n < 3; n++) begin
        send(random_frame(210 + n), 1'b1);
        gap(15);
      end
      drain();
    end

    // reset in traffic
    for (int n = 0; n < 5; n++) begin
      send(random_frame(220 + n), 1'b0);
      gap(15);
    end
    gap(7);
    #1 rst_n = 1'b0;
    reset_model();
    gap(3);
    #1 rst_n = 1'b1;
    check_config();
    random_config();
    write_config();
    for (int n = 0; n < 40; n++) begin
      send(random_frame(230 + n), 1'($urandom()));
      gap(15);
    end
    drain();

    if (triggers < 20 || saturated < 10 || mid_scores < 100) begin
      fail($sformatf(
           "weak coverage: %0d triggers, %0d saturated, %0d mid-range scores",
           triggers,
           saturated,
           mid_scores
           ));
    end
    if (errors == 0) begin
      $display("PASS tb_scorer: %0d decisions, %0d triggers, %0d saturated, %0d mid-range",
               decisions, triggers, saturated, mid_scores);
      $finish;
    end else begin
      $display("FAIL tb_scorer: %0d errors", errors);
      $fatal(1, "tb_scorer failed");
    end
  end

endmodule
