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
  logic          [1:0] latent_signed;
  logic                reg_wr;
  reg_addr_t           reg_addr;
  reg_data_t           reg_wdata;
  logic                host_bank;
  logic                active_bank;
  logic                swap_busy;
  logic                refused;
  logic          [1:0] bank_wr;
  reg_data_t           reg_rdata;
  logic                reg_rhit;
  logic                dec_valid;
  logic                dec_trigger;
  logic                dec_pass;
  logic          [7:0] dec_score;
  tag_t                dec_tag;
  frame_flags_t        dec_flags;
  logic                dec_bank;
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
      .i_host_bank    (host_bank),
      .i_active_bank  (active_bank),
      .i_swap_busy    (swap_busy),
      .o_refused      (refused),
      .o_bank_wr      (bank_wr),
      .o_reg_rdata    (reg_rdata),
      .o_reg_rhit     (reg_rhit),
      .o_dec_valid    (dec_valid),
      .o_dec_trigger  (dec_trigger),
      .o_dec_pass     (dec_pass),
      .o_dec_score    (dec_score),
      .o_dec_tag      (dec_tag),
      .o_dec_flags    (dec_flags),
      .o_dec_bank     (dec_bank),
      .o_tmr_mismatch (tmr_mismatch)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // MODEL
  // Score, pass, prescale phase and trigger bit written from the specification, with one copy
  // of the configuration per bank and one prescale count for both.
  typedef struct {
    int           cycle;
    logic         trigger;
    logic         pass;
    logic [7:0]   score;
    tag_t         tag;
    frame_flags_t flags;
    logic         bank;
  } decision_t;

  logic      [7:0] mean_m         [2][LATENTS];
  logic      [7:0] weight_m       [2][LATENTS];
  int              shift_m        [2];
  int              threshold_m    [2];
  int              prescale_m     [2];
  int              prescale_cnt_m;
  decision_t       expected       [$];
  int              cycle = 0;
  int              errors = 0;
  int              decisions = 0;
  int              triggers = 0;
  int              saturated = 0;
  int              mid_scores = 0;
  int              bank_decisions [2] = '{0, 0};
  int              writes_taken   [2] = '{0, 0};
  int              busy_taken = 0;
  int              busy_refused = 0;

  // Write rules seen by the bench
  logic            model_active = 1'b0;
  logic            model_busy = 1'b0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 30) $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  function automatic int latent_value(input logic [7:0] b, input bit is_signed);
    return is_signed ? int'($signed(b)) : int'(b);
  endfunction

  function automatic logic [7:0] model_score(input logic [LATENTS-1:0][7:0] z, input bit is_signed,
                                             input bit bank);
    longint sum = 0;
    longint shifted;
    for (int i = 0; i < LATENTS; i++) begin
      longint d = longint'(latent_value(
          z[i], is_signed
      )) - longint'(latent_value(
          mean_m[bank][i], is_signed
      ));
      sum += longint'(weight_m[bank][i]) * d * d;
    end
    shifted = sum >>> shift_m[bank];
    return (shifted > 255) ? 8'd255 : 8'(shifted);
  endfunction

  // The decision is queued when the frame enters, in frame order, so the prescale phase of
  // the model moves exactly once per front-end frame.
  function automatic decision_t model_decision(input latent_frame_t f, input logic [1:0] signs,
                                               input int now);
    decision_t d;
    logic      passes;
    d.cycle   = now + DEC_LAT;
    d.score   = model_score(f.latent, signs[f.bank], f.bank);
    passes    = (int'(d.score) > threshold_m[f.bank]);
    d.pass    = passes && !f.flags.selftest;
    d.trigger = passes && !f.flags.selftest && !f.flags.invalid && (prescale_cnt_m == 0);
    d.tag     = f.tag;
    d.flags   = f.flags;
    d.bank    = f.bank;
    if (!f.flags.selftest) begin
      prescale_cnt_m++;
      if (prescale_cnt_m >= prescale_m[f.bank]) prescale_cnt_m = 0;
    end
    return d;
  endfunction

  function automatic bit is_config_addr(input reg_addr_t addr);
    return (addr >= ADDR_SCORE_MEAN_FIRST && addr <= ADDR_PRESCALE);
  endfunction

  function automatic bit write_open(input logic bank);
    return (bank == model_active) || !model_busy;
  endfunction

  function automatic void model_write(input reg_addr_t addr, input reg_data_t data,
                                      input logic bank);
    int offset = int'(addr) - int'(ADDR_SCORE_MEAN_FIRST);
    if (!is_config_addr(addr) || !write_open(bank)) return;
    if (offset < LATENTS) mean_m[bank][offset] = data;
    else if (offset < 2 * LATENTS) weight_m[bank][offset-LATENTS] = data;
    else if (addr == ADDR_SCORE_SHIFT) shift_m[bank] = int'(data[4:0]);
    else if (addr == ADDR_THRESHOLD) threshold_m[bank] = int'(data);
    else prescale_m[bank] = int'(data);
  endfunction

  // CYCLE AND CHECKS
  always @(posedge clk) cycle <= cycle + 1;

  // Expected refusal and bank writes of the write in this cycle, shown in the next
  logic       refused_exp;
  logic [1:0] bank_wr_exp;

  always @(posedge clk) begin
    logic open;
    logic cfg;
    open = (host_bank == active_bank) || !swap_busy;
    cfg  = is_config_addr(reg_addr);
    refused_exp <= rst_n && reg_wr && cfg && !open;
    bank_wr_exp <= (rst_n && reg_wr && cfg && open) ? 2'(1 << host_bank) : 2'b00;
  end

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
                     dec_tag !== d.tag || dec_flags !== d.flags || dec_bank !== d.bank) begin
          fail($sformatf(
               "tag %0d: trigger %0b pass %0b score %0d flags %b bank %0b, expected %0b %0b %0d %b %0b",
               dec_tag,
               dec_trigger,
               dec_pass,
               dec_score,
               dec_flags,
               dec_bank,
               d.trigger,
               d.pass,
               d.score,
               d.flags,
               d.bank
               ));
        end
        if (d.trigger) triggers++;
        if (d.score == 8'd255) saturated++;
        else if (d.score > 0) mid_scores++;
        bank_decisions[d.bank]++;
      end else if (dec_valid) begin
        fail($sformatf("unexpected decision for tag %0d", dec_tag));
      end
      if (refused !== refused_exp || bank_wr !== bank_wr_exp) begin
        fail($sformatf(
             "write events: refused %0b bank writes %b, expected %0b %b",
             refused,
             bank_wr,
             refused_exp,
             bank_wr_exp
             ));
      end
      if (tmr_mismatch) fail("copies disagree without an upset");
    end else if (dec_valid || refused || bank_wr != '0) begin
      fail("decision or write event during reset");
    end
  end

  // DRIVERS
  // Host bank, active bank and swap busy matter only to writes, so they are random elsewhere.
  task automatic tick();
    @(posedge clk);
    #1;
    frame_valid = 1'b0;
    frame       = latent_frame_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    reg_wr      = 1'b0;
    reg_addr    = reg_addr_t'($urandom());
    reg_wdata   = reg_data_t'($urandom());
    host_bank   = 1'($urandom());
    active_bank = 1'($urandom());
    swap_busy   = 1'($urandom());
    soft_reset  = 1'b0;
  endtask

  task automatic write_reg(input reg_addr_t addr, input reg_data_t data, input logic bank = 1'b0);
    tick();
    reg_wr      = 1'b1;
    reg_addr    = addr;
    reg_wdata   = data;
    host_bank   = bank;
    active_bank = model_active;
    swap_busy   = model_busy;
    if (is_config_addr(addr)) begin
      if (write_open(bank)) writes_taken[bank]++;
      if (model_busy && write_open(bank)) busy_taken++;
      if (model_busy && !write_open(bank)) busy_refused++;
    end
    model_write(addr, data, bank);
  endtask

  task automatic write_config(input logic bank = 1'b0);
    for (int i = 0; i < LATENTS; i++) begin
      write_reg(ADDR_SCORE_MEAN_FIRST + reg_addr_t'(i), mean_m[bank][i], bank);
      write_reg(ADDR_SCORE_WEIGHT_FIRST + reg_addr_t'(i), weight_m[bank][i], bank);
    end
    // Bits above 4 of the shift register are not kept.
    write_reg(ADDR_SCORE_SHIFT, reg_data_t'(shift_m[bank]) | 8'hE0, bank);
    write_reg(ADDR_THRESHOLD, reg_data_t'(threshold_m[bank]), bank);
    write_reg(ADDR_PRESCALE, reg_data_t'(prescale_m[bank]), bank);
    tick();
  endtask

  // The scorer answers from a read register in the cycle after the address, so a read
  // presents the address for one clock edge and checks the answer after it.
  task automatic check_read(input reg_addr_t addr, input logic hit, input reg_data_t data,
                            input logic bank = 1'b0);
    reg_addr  = addr;
    host_bank = bank;
    tick();
    if (reg_rhit !== hit || (hit && reg_rdata !== data)) begin
      fail($sformatf(
           "read %h bank %0b: hit %0b data %h, expected %0b %h",
           addr,
           bank,
           reg_rhit,
           reg_rdata,
           hit,
           data
           ));
    end
  endtask

  task automatic check_config(input logic bank = 1'b0);
    tick();
    for (int i = 0; i < LATENTS; i++) begin
      check_read(ADDR_SCORE_MEAN_FIRST + reg_addr_t'(i), 1'b1, mean_m[bank][i], bank);
      check_read(ADDR_SCORE_WEIGHT_FIRST + reg_addr_t'(i), 1'b1, weight_m[bank][i], bank);
    end
    check_read(ADDR_SCORE_SHIFT, 1'b1, reg_data_t'(shift_m[bank]), bank);
    check_read(ADDR_THRESHOLD, 1'b1, reg_data_t'(threshold_m[bank]), bank);
    check_read(ADDR_PRESCALE, 1'b1, reg_data_t'(prescale_m[bank]), bank);
    check_read(ADDR_RAW_STATUS, 1'b0, '0, bank);
    check_read(ADDR_CNT_TRIGGERS, 1'b0, '0, bank);
    check_read(16'h00FF, 1'b0, '0, bank);
    check_read(16'h0200, 1'b0, '0, bank);
  endtask

  task automatic send(input latent_frame_t f, input logic [1:0] signs);
    tick();
    frame_valid   = 1'b1;
    frame         = f;
    latent_signed = signs;
    expected.push_back(model_decision(f, signs, cycle));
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
    f.bank  = 1'($urandom());
    f.flags = '0;
    for (int i = 0; i < LATENTS; i++) f.latent[i] = 8'($urandom());
    if ($urandom_range(9) == 0) f.flags.invalid = 1'b1;
    if ($urandom_range(9) == 0) f.flags.ecc = 1'b1;
    if ($urandom_range(9) == 0) f.flags.tag_gap = 1'b1;
    if ($urandom_range(14) == 0) f.flags.selftest = 1'b1;
    return f;
  endfunction

  task automatic random_config(input logic bank);
    for (int i = 0; i < LATENTS; i++) begin
      mean_m[bank][i]   = 8'($urandom());
      weight_m[bank][i] = ($urandom_range(7) == 0) ? 8'd255 : 8'($urandom());
    end
    shift_m[bank]     = ($urandom_range(4) == 0) ? $urandom_range(31) : $urandom_range(14, 20);
    threshold_m[bank] = $urandom_range(255);
    prescale_m[bank]  = ($urandom_range(3) == 0) ? $urandom_range(255) : $urandom_range(4);
  endtask

  task automatic reset_model();
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < LATENTS; i++) begin
        mean_m[b][i]   = '0;
        weight_m[b][i] = '0;
      end
      shift_m[b]     = 0;
      threshold_m[b] = 0;
      prescale_m[b]  = 0;
    end
    prescale_cnt_m = 0;
    expected.delete();
  endtask

  // PRESCALE SEQUENCE
  // Pass (P), fail (F), self-test (S) and invalid (I) frames of the banks given (0 or 1, all 0
  // when empty), with the trigger bits worked out by hand from the rules, not from the model.
  // Both banks score alike and differ only in their prescale.
  task automatic prescale_sequence(input int prescale0, input int prescale1, input string kinds,
                                   input string banks, input string bits);
    int first_tag = 100;
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < LATENTS; i++) begin
        mean_m[b][i]   = '0;
        weight_m[b][i] = 8'd1;
      end
      shift_m[b]     = 0;
      threshold_m[b] = 100;
    end
    prescale_m[0] = prescale0;
    prescale_m[1] = prescale1;
    write_config(1'b0);
    write_config(1'b1);
    tick();
    soft_reset     = 1'b1;
    prescale_cnt_m = 0;
    gap(2);
    for (int n = 0; n < kinds.len(); n++) begin
      latent_frame_t f = '0;
      f.tag  = tag_t'(first_tag + n);
      f.bank = (banks.len() > 0) && (banks[n] == "1");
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
      send(f, 2'b00);
      if (expected[$].trigger !== (bits[n] == "T")) begin
        fail($sformatf("model and hand disagree on frame %0d of %s", n, kinds));
      end
      gap(15);
    end
    drain();
  endtask

  // SIGN MODE AND COPY BY BANK
  // Latent 3 is 0xEC in every frame, -20 or 236. Bank 0 has mean 0, weight 1 and shift 8, so
  // it scores 236^2 >> 8 = 217 unsigned and 400 >> 8 = 1 signed. Bank 1 has weight 2 and
  // shift 9 on latent 3, which gives the same scores, and threshold 220 against 100 in bank 0,
  // so an unsigned frame passes in bank 0 only.
  task automatic bank_sequence();
    int score_hand[2][2] = '{'{217, 1}, '{217, 1}};  // [bank][signed]
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < LATENTS; i++) begin
        mean_m[b][i]   = '0;
        weight_m[b][i] = (i == 3) ? 8'(b + 1) : 8'd0;
      end
      shift_m[b]     = 8 + b;
      threshold_m[b] = (b == 0) ? 100 : 220;
      prescale_m[b]  = 0;
    end
    write_config(1'b0);
    write_config(1'b1);
    for (int n = 0; n < 16; n++) begin
      latent_frame_t f = '0;
      logic [1:0] signs;
      bit is_signed;
      signs       = 2'(n >> 2);
      f.tag       = tag_t'(160 + n);
      f.bank      = n[0];
      f.latent[3] = 8'hEC;
      is_signed   = signs[f.bank];
      send(f, signs);
      if (expected[$].score !== 8'(score_hand[f.bank][is_signed]) ||
          expected[$].pass !== (score_hand[f.bank][is_signed] > threshold_m[f.bank])) begin
        fail($sformatf("model and hand disagree on bank frame %0d", n));
      end
      gap(15);
    end
    drain();
  endtask

  // WRITES DURING A SWAP
  // Random writes through both host banks with a swap pending or in progress: the active copy
  // takes them, the shadow copy refuses them. Frames of both banks then show the copies.
  task automatic busy_sequence(input logic active);
    model_active = active;
    model_busy   = 1'b1;
    for (int n = 0; n < 80; n++) begin
      reg_addr_t addr = ADDR_SCORE_MEAN_FIRST + reg_addr_t'($urandom_range(2 * LATENTS + 3));
      logic      bank = 1'($urandom());
      reg_data_t data = reg_data_t'($urandom());
      // Large weights and shifts keep the scores away from 0 and 255.
      if (addr == ADDR_SCORE_SHIFT) data = reg_data_t'($urandom_range(12, 18));
      write_reg(addr, data, bank);
    end
    tick();
    model_busy = 1'b0;
    check_config(1'b0);
    check_config(1'b1);
    for (int n = 0; n < 20; n++) begin
      send(random_frame(180 + n), 2'($urandom()));
      gap(15);
    end
    drain();
  endtask

  // SHADOW LOAD IN TRAFFIC
  // Frames of one bank every 16 cycles with a host write in every cycle between them. With no
  // swap the frames are of the active bank and the writes go to the shadow copy. With a swap
  // in progress the frames are of the old bank, now the shadow, and the writes go to both
  // copies. The copy of the frames in flight must never change.
  task automatic shadow_load_sequence(input logic active, input logic busy);
    logic frame_bank = busy ? !active : active;
    model_active = active;
    model_busy   = busy;
    for (int n = 0; n < 30; n++) begin
      latent_frame_t f = random_frame(n);
      f.bank = frame_bank;
      send(f, 2'($urandom()));
      for (int k = 0; k < 15; k++) begin
        reg_addr_t addr = ADDR_SCORE_MEAN_FIRST + reg_addr_t'($urandom_range(2 * LATENTS + 2));
        reg_data_t data = reg_data_t'($urandom());
        if (addr == ADDR_SCORE_SHIFT) data = reg_data_t'($urandom_range(12, 18));
        write_reg(addr, data, busy ? 1'($urandom()) : !active);
      end
    end
    drain();
    model_busy = 1'b0;
    check_config(1'b0);
    check_config(1'b1);
    for (int n = 0; n < 20; n++) begin
      send(random_frame(190 + n), 2'($urandom()));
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
    latent_signed = 2'b00;
    reg_wr        = 1'b0;
    reg_addr      = '0;
    reg_wdata     = '0;
    host_bank     = 1'b0;
    active_bank   = 1'b0;
    swap_busy     = 1'b0;
    reset_model();
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // a frame and a read in the first cycle after reset
    frame_valid = 1'b1;
    frame       = random_frame(7);
    frame.flags = '0;
    expected.push_back(model_decision(frame, 2'b00, cycle));
    check_read(ADDR_THRESHOLD, 1'b1, 8'h00);
    drain();

    // threshold and prescale in bank 0
    prescale_sequence(3, 0, "PPPPFPPPSPIP", "", "T..T..T.....");
    prescale_sequence(1, 0, "PFPSPIP", "", "T.T.T.T");
    prescale_sequence(0, 0, "PPFP", "", "TT.T");
    prescale_sequence(2, 0, "FPPPPFP", "", "..T.T.T");

    // One prescale count across bank changes. Bank 1 with PRESCALE 2 meets a count of 2 from
    // bank 0 and returns it to 0, and a self-test frame of either bank holds it.
    prescale_sequence(3, 2, "PPPPPPPPPPP", "00111010001", "T..T.T.T..T");
    prescale_sequence(4, 0, "PPPPPSPPFP", "0001100110", "T...T.T..T");
    prescale_sequence(2, 3, "PPFPSPPIPP", "1010101010", "T....T..T.");

    // sign mode, means, weights, shift and threshold of each frame's own bank
    bank_sequence();

    // random frames, configurations and spacing in both banks
    for (int n = 0; n < RANDOM_FRAMES; n++) begin
      if (n % 25 == 0) begin
        drain();
        model_active = 1'($urandom());
        random_config(1'b0);
        random_config(1'b1);
        write_config(1'b0);
        write_config(1'b1);
        check_config(1'b0);
        check_config(1'b1);
      end
      send(random_frame(n), 2'($urandom()));
      gap(($urandom_range(2) == 0) ? 15 : 15 + $urandom_range(20));
    end
    drain();

    // writes while a swap is pending or in progress, with either bank active
    for (int k = 0; k < 6; k++) busy_sequence(1'(k));

    // shadow copy loaded while the other bank's frames are scored
    for (int k = 0; k < 4; k++) shadow_load_sequence(1'(k), 1'(k >> 1));

    // soft reset in traffic: decisions not yet shown are dropped and the prescale restarts
    for (int k = 0; k < 20; k++) begin
      int at;
      at = $urandom_range(40);
      for (int n = 0; n < 4; n++) begin
        send(random_frame(200 + n), 2'b00);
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
        send(random_frame(210 + n), 2'b11);
        gap(15);
      end
      drain();
    end

    // reset in traffic
    for (int n = 0; n < 5; n++) begin
      send(random_frame(220 + n), 2'b00);
      gap(15);
    end
    gap(7);
    #1 rst_n = 1'b0;
    reset_model();
    gap(3);
    #1 rst_n = 1'b1;
    check_config(1'b0);
    check_config(1'b1);
    random_config(1'b0);
    random_config(1'b1);
    write_config(1'b0);
    write_config(1'b1);
    for (int n = 0; n < 40; n++) begin
      send(random_frame(230 + n), 2'($urandom()));
      gap(15);
    end
    drain();

    if (triggers < 20 || saturated < 10 || mid_scores < 100 || bank_decisions[0] < 300 ||
        bank_decisions[1] < 300 || writes_taken[0] < 100 || writes_taken[1] < 100 ||
        busy_taken < 100 || busy_refused < 100) begin
      fail($sformatf(
           "weak coverage: %0d triggers, %0d saturated, %0d mid-range scores, %0d and %0d decisions by bank, %0d taken and %0d refused writes in a swap",
           triggers,
           saturated,
           mid_scores,
           bank_decisions[0],
           bank_decisions[1],
           busy_taken,
           busy_refused
           ));
    end
    if (errors == 0) begin
      $display(
          "PASS tb_scorer: %0d decisions (%0d bank 0, %0d bank 1), %0d triggers, %0d saturated, %0d mid-range, writes in a swap %0d taken %0d refused",
          decisions, bank_decisions[0], bank_decisions[1], triggers, saturated, mid_scores,
          busy_taken, busy_refused);
      $finish;
    end else begin
      $display("FAIL tb_scorer: %0d errors", errors);
      $fatal(1, "tb_scorer failed");
    end
  end

endmodule
