// Unit testbench of the link selects by bank in the front end and of the self-test signature by bank.
module tb_fe_port;
  import rp_pkg::*;
  import rp_reg_pkg::*;

  // verilator lint_off WIDTHEXPAND
  // Every checked field is compared as a 32-bit number.

  localparam int SEED = 32'h0fe0_ba4c;
  localparam int LINK_LAT = 4;  // strobe at the pins to word 0 at the tile inputs
  localparam int BANK_LAT = 2;  // strobe at the pins to the first cycle of the period's bank
  localparam int RESULT_LAT = 2;  // leaving golden frame to the pass or fail pulse

  typedef logic [GAIN_WORD_W-1:0] gain_word_t;
  typedef logic [FE_W-1:0] fe_word_t;
  typedef logic [LATENTS-1:0][ACT_W-1:0] latents_t;
  typedef link_cfg_t [IN_LINKS-1:0] bank_links_t;

  typedef struct {
    bit golden;
    bit bank;
  } planned_frame_t;

  logic clk;
  logic rst_n = 1'b0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // STIMULUS
  fe_word_t fe_cells = '0;
  logic fe_strobe = 1'b0;
  tag_t fe_tag = '0;
  seq_state_e state = SEQ_CONFIG;
  logic expect_frame = 1'b0;
  logic bank = 1'b0;
  bank_links_t [1:0] link_cfg;
  logic gain_we = 1'b0;
  logic [1:0] gain_idx = '0;
  gain_word_t gain_wdata = '0;
  logic start = 1'b0;
  logic [1:0][SIGNATURE_W-1:0] signature = '0;
  logic frame_valid = 1'b0;
  logic frame_selftest = 1'b0;
  logic frame_bank = 1'b0;
  latents_t frame_latent = '0;
  logic host_we = 1'b0;
  logic [1:0] host_idx = '0;
  fe_word_t host_wdata = '0;
  reg_addr_t addr = '0;

  // DUT SIGNALS
  logic strobe;
  logic accept;
  tag_t acc_tag;
  logic tag_gap;
  logic missing;
  logic inframe;
  logic dropped;
  logic golden_slot;
  logic displaced;
  logic take;
  fe_word_t golden_word;
  logic [IN_LINKS-1:0] edge_valid;
  link_t [IN_LINKS-1:0] edge_data;
  logic [FAR_LINKS-1:0] far_valid;
  link_t [FAR_LINKS-1:0] far_data;
  logic raw_valid;
  fe_word_t raw_word;
  logic [1:0] raw_idx;
  logic gain_rdone;
  gain_word_t gain_rdata;
  logic gain_ce;
  logic gain_ue;
  logic fe_mismatch;
  logic host_rdone;
  fe_word_t host_rdata;
  logic golden_ce;
  logic golden_ue;
  logic refused;
  logic pass;
  logic fail_pulse;
  reg_data_t st_rdata;
  logic st_rhit;
  logic st_mismatch;

  rp_fe_port u_fe (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_soft_reset  (1'b0),
      .i_fe_cells    (fe_cells),
      .i_fe_strobe   (fe_strobe),
      .i_fe_tag      (fe_tag),
      .i_state       (state),
      .i_expect      (expect_frame),
      .i_golden_take (take),
      .i_link_cfg    (link_cfg),
      .i_bank        (bank),
      .o_strobe      (strobe),
      .o_accept      (accept),
      .o_tag         (acc_tag),
      .o_tag_gap     (tag_gap),
      .o_missing     (missing),
      .o_inframe     (inframe),
      .o_dropped     (dropped),
      .o_golden_slot (golden_slot),
      .o_displaced   (displaced),
      .i_golden_word (golden_word),
      .o_edge_valid  (edge_valid[NEAR_LINKS-1:0]),
      .o_edge_data   (edge_data[NEAR_LINKS-1:0]),
      .o_far_valid   (far_valid),
      .o_far_data    (far_data),
      .o_raw_valid   (raw_valid),
      .o_raw_word    (raw_word),
      .o_raw_idx     (raw_idx),
      .i_gain_we     (gain_we),
      .i_gain_rd     (1'b0),
      .i_gain_idx    (gain_idx),
      .i_gain_wdata  (gain_wdata),
      .o_gain_rdone  (gain_rdone),
      .o_gain_rdata  (gain_rdata),
      .o_gain_ce     (gain_ce),
      .o_gain_ue     (gain_ue),
      .o_tmr_mismatch(fe_mismatch)
  );

  // The E and S links are checked behind their corner register, at the tile inputs.
  rp_edge_reg #(
      .LINKS(FAR_LINKS)
  ) u_far (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_soft_reset(1'b0),
      .i_link_valid(far_valid),
      .i_link_data (far_data),
      .o_link_valid(edge_valid[IN_LINKS-1:NEAR_LINKS]),
      .o_link_data (edge_data[IN_LINKS-1:NEAR_LINKS])
  );

  rp_selftest u_st (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_soft_reset    (1'b0),
      .i_start         (start),
      .i_state         (state),
      .i_expect        (expect_frame),
      .i_signature     (signature),
      .o_take          (take),
      .o_word          (golden_word),
      .i_frame_valid   (frame_valid),
      .i_frame_selftest(frame_selftest),
      .i_frame_bank    (frame_bank),
      .i_frame_latent  (frame_latent),
      .i_host_we       (host_we),
      .i_host_rd       (1'b0),
      .i_host_idx      (host_idx),
      .i_host_wdata    (host_wdata),
      .o_host_rdone    (host_rdone),
      .o_host_rdata    (host_rdata),
      .o_ce            (golden_ce),
      .o_ue            (golden_ue),
      .o_refused       (refused),
      .o_pass          (pass),
      .o_fail          (fail_pulse),
      .i_addr          (addr),
      .o_rdata         (st_rdata),
      .o_rhit          (st_rhit),
      .o_tmr_mismatch  (st_mismatch)
  );

  int errors = 0;
  int checks = 0;
  int cyc = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 40) $display("FAIL cycle %0d: %s", cyc, what);
  endtask

  task automatic check_eq(input string what, input logic [255:0] got, input logic [255:0] exp);
    checks++;
    if (got !== exp) fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, exp));
  endtask

  // REFERENCE FUNCTIONS
  // CRC-16 with polynomial 0x1021 and initial value 0xFFFF, no final XOR, bytes MSB first,
  // taken byte-wise from a table.
  logic [15:0] crc_table[256];

  function automatic void build_crc_table();
    for (int b = 0; b < 256; b++) begin
      logic [15:0] r;
      r = 16'(b) << 8;
      for (int i = 0; i < 8; i++) r = r[15] ? ((r << 1) ^ 16'h1021) : (r << 1);
      crc_table[b] = r;
    end
  endfunction

  function automatic logic [15:0] latent_crc(input latents_t l);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int n = 0; n < LATENTS; n++) crc = (crc << 8) ^ crc_table[crc[15:8]^l[n]];
    return crc;
  endfunction

  // Link l carries activations 2q and 2q+1 of the word, q the pair of its LINK_CFG.
  function automatic link_t [IN_LINKS-1:0] ref_links(input fe_word_t cells, input gain_word_t gains,
                                                     input bank_links_t cfg);
    logic [FE_CELLS-1:0][7:0] act;
    link_t [IN_LINKS-1:0] links;
    for (int j = 0; j < FE_CELLS; j++) begin
      int a;
      a = (int'(cells[j*CELL_W+:CELL_W]) * int'(gains[j*GAIN_ENTRY_W+:GAIN_W]) + 128) >> 8;
      if (a > 255) a = 255;
      if (gains[j*GAIN_ENTRY_W+GAIN_W]) a = 0;
      act[j] = 8'(a);
    end
    for (int l = 0; l < IN_LINKS; l++) links[l] = {act[2*cfg[l].pair+1], act[2*cfg[l].pair]};
    return links;
  endfunction

  // PLAN
  // Everything the bench drives is planned by cycle ahead of a run. A planned value holds
  // until the next one, as the sequencer's and the swap unit's registers do.
  int strobe_plan[int];
  seq_state_e state_plan[int];
  bit expect_plan[int];
  bit bank_plan[int];
  bit start_plan[int];
  bit result_plan[int];  // the golden frame leaves the core
  bit other_plan[int];  // a frame without the self-test flag leaves the core
  planned_frame_t frame_plan[int];  // by the cycle of its slot at the pins
  fe_word_t cells_at[int];
  fe_word_t golden[FE_WORDS];
  gain_word_t gains[FE_WORDS];
  latents_t result_latents;
  bit result_bank;
  int n_pass = 0;
  int n_fail = 0;
  int n_refused = 0;
  int n_golden = 0;
  int words_checked[2] = '{0, 0};
  int boundary_frames = 0;

  // PIN AND CONTROL DRIVER
  always @(negedge clk) begin
    fe_strobe <= strobe_plan.exists(cyc);
    fe_tag    <= strobe_plan.exists(cyc) ? tag_t'(strobe_plan[cyc]) : tag_t'($urandom);
    for (int j = 0; j < FE_CELLS; j++) fe_cells[j*CELL_W+:CELL_W] <= CELL_W'($urandom);
    if (state_plan.exists(cyc)) state <= state_plan[cyc];
    if (bank_plan.exists(cyc)) bank <= bank_plan[cyc];
    expect_frame   <= expect_plan.exists(cyc);
    start          <= start_plan.exists(cyc);
    frame_valid    <= result_plan.exists(cyc) || other_plan.exists(cyc);
    frame_selftest <= result_plan.exists(cyc);
    frame_bank     <= result_plan.exists(cyc) ? result_bank : ~result_bank;
    frame_latent   <= result_plan.exists(cyc) ? result_latents : latents_t'({$urandom, $urandom});
  end

  always @(posedge clk) cells_at[cyc] = fe_cells;

  // MONITOR
  // Word k of the frame of slot n is at the tile inputs in cycle n + LINK_LAT + k, with the
  // LINK_CFG of the frame's bank.
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (rst_n) begin
      int slot;
      int word;
      slot = -1;
      word = 0;
      for (int k = 0; k < FE_WORDS; k++) begin
        if (frame_plan.exists(cyc - LINK_LAT - k)) begin
          slot = cyc - LINK_LAT - k;
          word = k;
        end
      end
      if (slot < 0) begin
        if (edge_valid != '0) fail($sformatf("links valid %h outside a frame", edge_valid));
      end else begin
        planned_frame_t f;
        fe_word_t cells;
        link_t [IN_LINKS-1:0] expected;
        f = frame_plan[slot];
        cells = f.golden ? golden[word] : cells_at[slot+word];
        expected = ref_links(cells, gains[word], link_cfg[f.bank]);
        checks++;
        if (edge_valid !== '1 || edge_data !== expected) begin
          fail($sformatf(
               "slot %0d word %0d bank %0d golden %0d: valid %h links %h, model %h",
               slot,
               word,
               f.bank,
               f.golden,
               edge_valid,
               edge_data,
               expected
               ));
        end
        words_checked[f.bank]++;
      end
      n_pass += pass;
      n_fail += fail_pulse;
      n_refused += refused;
      n_golden += golden_slot;
      if (fe_mismatch || st_mismatch) fail("TMR mismatch without an upset");
    end
  end

  // HELPERS
  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_until(input int c);
    while (cyc < c) @(negedge clk);
  endtask

  task automatic write_gain(input int k, input gain_word_t data);
    @(negedge clk);
    gain_we = 1'b1;
    gain_idx = 2'(k);
    gain_wdata = data;
    gains[k] = data;
    @(negedge clk);
    gain_we = 1'b0;
  endtask

  task automatic write_golden(input int k, input fe_word_t data);
    @(negedge clk);
    host_we = 1'b1;
    host_idx = 2'(k);
    host_wdata = data;
    golden[k] = data;
    @(negedge clk);
    host_we = 1'b0;
  endtask

  // The self-test answers for i_addr from a register in the cycle after it.
  task automatic read_reg(input reg_addr_t a, output reg_data_t value);
    addr = a;
    @(posedge clk);
    #1;
    value = st_rdata;
    @(negedge clk);
  endtask

  task automatic random_links();
    for (int l = 0; l < IN_LINKS; l++) begin
      link_cfg[0][l].pair = PAIR_W'($urandom);
      link_cfg[1][l].pair = link_cfg[0][l].pair ^ PAIR_W'($urandom_range(1, PAIRS - 1));
    end
  endtask

  // A GOLDEN CASE
  // The golden frame takes the slot of period golden_period. The frame leaving the core is
  // played here, with the bank of that period, a few periods later.
  typedef struct {
    int period;
    bit match_bank;  // the bank whose SIGNATURE is the CRC of the frame
    bit displace;    // a strobe comes in the golden slot
  } golden_case_t;

  // RUN
  // One run from a start in ARMED. banks[p] is the bank of period p. Period 0 is the start,
  // which keeps the bank that is active. Off-phase strobes between slots are dropped.
  task automatic run(input int ii, input bit banks[$], input golden_case_t cases[$],
                     input bit empty[$]);
    int c0;
    int periods;
    int first_tag;
    c0 = cyc + 8;
    periods = banks.size();
    first_tag = $urandom_range(0, 255);
    state_plan[c0-4] = SEQ_ARMED;
    state_plan[c0+2] = SEQ_RUN;
    bank_plan[c0-4] = banks[0];
    for (int p = 0; p < periods; p++) begin
      int slot;
      bit golden_here;
      bit displace;
      slot = c0 + p * ii;
      golden_here = 0;
      displace = 0;
      foreach (cases[g]) begin
        if (cases[g].period == p) begin
          golden_here = 1;
          displace = cases[g].displace;
          start_plan[slot-ii+6] = 1;
        end
      end
      if (p > 0) begin
        expect_plan[slot+1] = 1;
        bank_plan[slot+BANK_LAT] = banks[p];
        if (banks[p] != banks[p-1]) boundary_frames++;
      end
      if (golden_here) begin
        if (displace) strobe_plan[slot] = (first_tag + p) % 256;
        frame_plan[slot] = '{golden: 1, bank: banks[p]};
      end else if (p < empty.size() && empty[p]) begin
        // an empty slot gives no words
      end else begin
        strobe_plan[slot] = (first_tag + p) % 256;
        frame_plan[slot]  = '{golden: 0, bank: banks[p]};
      end
      if ($urandom_range(5) == 0) strobe_plan[slot+8] = $urandom_range(0, 255);
    end
    state_plan[c0+periods*ii+1] = SEQ_CONFIG;

    foreach (cases[g]) begin
      int slot;
      int leave;
      int pass_before;
      int fail_before;
      logic [15:0] crc;
      reg_data_t status;
      reg_data_t seen_lo;
      reg_data_t seen_hi;
      string what;
      slot = c0 + cases[g].period * ii;
      leave = slot + 2 * ii + 9;
      what = $sformatf(
          "golden frame of bank %0d, signature of bank %0d",
          banks[cases[g].period],
          cases[g].match_bank
      );
      wait_until(slot - 2);
      result_bank = banks[cases[g].period];
      result_latents = latents_t'({$urandom, $urandom, $urandom, $urandom});
      crc = latent_crc(result_latents);
      signature[cases[g].match_bank] = crc;
      signature[~cases[g].match_bank] = crc ^ (16'h0001 << $urandom_range(0, 15));
      other_plan[leave-3] = 1;
      result_plan[leave] = 1;
      pass_before = n_pass;
      fail_before = n_fail;
      wait_until(leave + RESULT_LAT + 1);
      if (cases[g].match_bank == result_bank) begin
        check_eq({what, ": pass"}, n_pass - pass_before, 1);
        check_eq({what, ": no fail"}, n_fail - fail_before, 0);
      end else begin
        check_eq({what, ": no pass"}, n_pass - pass_before, 0);
        check_eq({what, ": fail"}, n_fail - fail_before, 1);
      end
      read_reg(ADDR_SELFTEST_STATUS, status);
      check_eq({what, ": SELFTEST_STATUS"}, status,
               cases[g].match_bank == result_bank ?
               (1 << SELFTEST_STATUS_DONE) | (1 << SELFTEST_STATUS_PASS) :
               (1 << SELFTEST_STATUS_DONE) | (1 << SELFTEST_STATUS_FAIL));
      read_reg(ADDR_SIGNATURE_SEEN_LO, seen_lo);
      read_reg(ADDR_SIGNATURE_SEEN_HI, seen_hi);
      check_eq({what, ": SIGNATURE_SEEN"}, {seen_hi, seen_lo}, crc);
    end
    wait_until(c0 + periods * ii + 12);
  endtask

  // TESTS
  task automatic test_crc_reference();
    latents_t l;
    logic [15:0] crc;
    byte unsigned text[9] = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
    crc = 16'hFFFF;
    foreach (text[i]) crc = (crc << 8) ^ crc_table[crc[15:8]^text[i]];
    check_eq("reference CRC of 123456789", crc, 16'h29B1);
  endtask

  // Minimum II, a swap to bank 1 and back, golden frames of both banks in the boundary periods
  // and after them, each against the signature of either bank.
  task automatic test_swaps_min_ii();
    bit banks[$];
    golden_case_t cases[$];
    for (int p = 0; p < 60; p++) banks.push_back(p >= 10 && p < 30);
    cases = '{
        '{period: 10, match_bank: 1, displace: 1},
        '{period: 16, match_bank: 0, displace: 0},
        '{period: 30, match_bank: 0, displace: 1},
        '{period: 36, match_bank: 1, displace: 1}
    };
    run(16, banks, cases, '{});
  endtask

  // A run that starts in bank 1, with the bank changing at random period starts, some of them
  // in consecutive periods, and empty slots.
  task automatic test_random_banks(input int ii);
    bit banks[$];
    bit empty[$];
    golden_case_t cases[$];
    banks.push_back(1'b1);
    empty.push_back(1'b0);
    for (int p = 1; p < 80; p++) begin
      banks.push_back(($urandom_range(2) == 0) ? ~banks[p-1] : banks[p-1]);
      empty.push_back($urandom_range(7) == 0);
    end
    cases = '{
        '{period: 20, match_bank: 1'($urandom), displace: 1'($urandom)},
        '{period: 45, match_bank: 1'($urandom), displace: 1'($urandom)},
        '{period: 70, match_bank: 1'($urandom), displace: 1'($urandom)}
    };
    run(ii, banks, cases, empty);
  endtask

  // SEQUENCE
  initial begin
    void'($urandom(SEED));
    build_crc_table();
    random_links();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);

    for (int k = 0; k < FE_WORDS; k++) begin
      gain_word_t g;
      fe_word_t   w;
      for (int j = 0; j < FE_CELLS; j++) begin
        g[j*GAIN_ENTRY_W+:GAIN_W] = GAIN_W'($urandom_range(16, 255));
        g[j*GAIN_ENTRY_W+GAIN_W]  = ($urandom_range(7) == 0);
      end
      for (int j = 0; j < FE_W; j += 32) w[j+:32] = $urandom;
      write_gain(k, g);
      write_golden(k, w);
    end

    test_crc_reference();
    test_swaps_min_ii();
    random_links();
    test_random_banks(23);
    random_links();
    test_random_banks(40);

    check_eq("golden slots", n_golden, 10);
    check_eq("no refused self-test", n_refused, 0);
    if (words_checked[0] < 200 || words_checked[1] < 200 || boundary_frames < 20)
      fail($sformatf(
           "words of bank 0 %0d, of bank 1 %0d, boundary frames %0d",
           words_checked[0],
           words_checked[1],
           boundary_frames
           ));
    $display("link words of bank 0 %0d, of bank 1 %0d, bank changes %0d, pass %0d, fail %0d",
             words_checked[0], words_checked[1], boundary_frames, n_pass, n_fail);
    if (errors == 0) begin
      $display("PASS tb_fe_port (%0d checks)", checks);
      $finish;
    end else begin
      $display("FAIL tb_fe_port (%0d of %0d checks failed)", errors, checks);
      $fatal(1, "tb_fe_port failed");
    end
  end

  // WATCHDOG
  initial begin
    repeat (20000) @(posedge clk);
    $display("FAIL tb_fe_port cycle watchdog at cycle %0d", cyc);
    $fatal(1, "tb_fe_port cycle watchdog");
  end

endmodule
