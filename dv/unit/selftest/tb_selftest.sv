// Unit testbench of the golden-frame self-test with the front end, the sequencer and the egress.
module tb_selftest;
  import rp_pkg::*;
  import rp_reg_pkg::*;

  // verilator lint_off WIDTHEXPAND
  // Every checked field is compared as a 32-bit number.

  localparam int II = 16;
  localparam int EGRESS_STEP = 13;
  localparam int SEED = 32'h5e1f_7e57;
  localparam int GAIN_ECC_W = ecc_width(GAIN_WORD_W);
  localparam int GOLDEN_ECC_W = ecc_width(FE_W);
  localparam int GOLDEN_CODE_W = FE_W + GOLDEN_ECC_W;
  localparam int GAIN_CODE_W = GAIN_WORD_W + GAIN_ECC_W;
  localparam int CODE_W = GOLDEN_CODE_W > GAIN_CODE_W ? GOLDEN_CODE_W : GAIN_CODE_W;
  localparam int SCRUB_WAIT = 4 * 256 + 20;

  typedef logic [GAIN_WORD_W-1:0] gain_word_t;
  typedef logic [FE_W-1:0] golden_word_t;
  typedef logic [GOLDEN_CODE_W-1:0] golden_code_t;
  typedef logic [GAIN_CODE_W-1:0] gain_code_t;
  typedef logic [CODE_W-1:0] code_t;
  typedef logic [LATENTS-1:0][ACT_W-1:0] latents_t;

  logic clk;
  logic rst_n = 1'b0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // STIMULUS
  logic [FE_W-1:0] fe_cells = '0;
  logic fe_strobe = 1'b0;
  tag_t fe_tag = '0;
  logic soft_reset = 1'b0;
  logic start = 1'b0;
  logic [1:0][SIGNATURE_W-1:0] signature = '0;
  cfg_t cfg;
  bank_cfg_t [1:0] bank_cfg;
  logic bank = 1'b0;  // active bank, held by the swap unit in the block
  mem_addr_t base;
  logic gain_we = 1'b0;
  logic [1:0] gain_idx = '0;
  gain_word_t gain_wdata = '0;
  logic host_we = 1'b0;
  logic host_rd = 1'b0;
  logic [1:0] host_idx = '0;
  golden_word_t host_wdata = '0;
  reg_addr_t addr = '0;
  link_t [ROWS-1:0] egress_data;

  // DUT SIGNALS
  logic accept;
  tag_t acc_tag;
  logic tag_gap;
  logic missing;
  logic strobe;
  logic inframe;
  logic dropped;
  logic golden_slot;
  logic displaced;
  golden_word_t golden_word;
  logic [IN_LINKS-1:0] edge_valid;
  link_t [IN_LINKS-1:0] edge_data;
  logic [FAR_LINKS-1:0] far_valid;
  link_t [FAR_LINKS-1:0] far_data;
  link_cfg_t [1:0][IN_LINKS-1:0] link_cfg;
  logic raw_valid;
  logic [FE_W-1:0] raw_word;
  logic [1:0] raw_idx;
  logic gain_rdone;
  gain_word_t gain_rdata;
  logic gain_ce;
  logic gain_ue;
  logic fe_mismatch;
  seq_state_e state;
  logic expect_frame;
  tmr_bit_t sync_start;
  tmr_bit_t sync_stop;
  tmr_bit_t sync_period;
  logic [1:0] eg_cap;
  logic tok_rd;
  token_t token;
  logic mem_allow;
  logic seq_mismatch;
  logic take;
  logic host_rdone;
  golden_word_t host_rdata;
  logic golden_ce;
  logic golden_ue;
  logic refused;
  logic pass;
  logic fail_pulse;
  reg_data_t st_rdata;
  logic st_rhit;
  logic st_mismatch;
  logic egress_mismatch;
  logic frame_valid;
  latent_frame_t frame;
  reg_data_t mon_rdata;
  logic mon_rhit;
  logic selftest_refused_sticky;

  rp_fe_port u_fe (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_soft_reset  (soft_reset),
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
      .i_soft_reset(soft_reset),
      .i_link_valid(far_valid),
      .i_link_data (far_data),
      .o_link_valid(edge_valid[IN_LINKS-1:NEAR_LINKS]),
      .o_link_data (edge_data[IN_LINKS-1:NEAR_LINKS])
  );

  rp_sequencer u_seq (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_soft_reset   (soft_reset),
      .i_cfg          (cfg),
      .i_bank_cfg     (bank_cfg),
      .i_bank         (bank),
      .i_base         (base),
      .i_bank_fits    (1'b1),
      .i_reg_wr       (1'b0),
      .i_strobe       (strobe),
      .i_accept       (accept),
      .i_tag          (acc_tag),
      .i_tag_gap      (tag_gap),
      .i_selftest     (golden_slot),
      .i_inframe      (inframe),
      .i_alarm        (1'b0),
      .i_mem_req      (3'b000),
      .i_maint_armed  (3'b000),
      .o_state        (state),
      .o_expect       (expect_frame),
      .o_sync_start   (sync_start),
      .o_sync_stop    (sync_stop),
      .o_sync_period  (sync_period),
      .o_sync_maint   (),
      .o_sync_base    (),
      .o_eg_cap       (eg_cap),
      .o_tok_rd       (tok_rd),
      .o_token        (token),
      .o_mem_allow    (mem_allow),
      .o_period_start (),
      .o_start        (),
      .o_tiles_stop   (),
      .o_scrub_advance(),
      .o_tmr_mismatch (seq_mismatch)
  );

  rp_selftest u_st (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_soft_reset    (soft_reset),
      .i_start         (start),
      .i_state         (state),
      .i_expect        (expect_frame),
      .i_signature     (signature),
      .o_take          (take),
      .o_word          (golden_word),
      .i_frame_valid   (frame_valid),
      .i_frame_selftest(frame.flags.selftest),
      .i_frame_bank    (frame.bank),
      .i_frame_latent  (frame.latent),
      .i_host_we       (host_we),
      .i_host_rd       (host_rd),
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

  rp_egress u_egress (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_soft_reset  (soft_reset),
      .i_egress_valid('1),
      .i_egress_data (egress_data),
      .i_eg_cap      (eg_cap),
      .i_tok_rd      (tok_rd),
      .i_token       (token),
      .o_frame_valid (frame_valid),
      .o_frame       (frame),
      .o_tmr_mismatch(egress_mismatch)
  );

  rp_upset_mon u_mon (
      .i_clk                    (clk),
      .i_rst_n                  (rst_n),
      .i_soft_reset             (soft_reset),
      .i_missing                (missing),
      .i_dropped                (dropped),
      .i_tag_error              (accept & tag_gap),
      .i_displaced              (displaced),
      .i_selftest_pass          (pass),
      .i_selftest_fail          (fail_pulse),
      .i_lockstep_err           (1'b0),
      .i_control_upset          (1'b0),
      .i_config_upset           (1'b0),
      .i_ecc_corrected          (golden_ce),
      .i_ecc_uncorrected        (golden_ue),
      .i_alarm_set              (1'b0),
      .i_alarm_clr              (1'b0),
      .i_refused_set            (1'b0),
      .i_refused_clr            (1'b0),
      .i_stuck_set              (1'b0),
      .i_stuck_clr              (1'b0),
      .i_selftest_refused_set   (refused),
      .i_selftest_refused_clr   (1'b0),
      .i_rd                     (1'b0),
      .i_addr                   (addr),
      .o_rdata                  (mon_rdata),
      .o_rhit                   (mon_rhit),
      .o_alarm                  (),
      .o_refused_sticky         (),
      .o_stuck_sticky           (),
      .o_selftest_refused_sticky(selftest_refused_sticky),
      .o_tmr_mismatch           ()
  );

  int errors = 0;
  int checks = 0;
  int cyc = 0;

  task automatic fail(input string what);
    errors++;
    $display("FAIL cycle %0d: %s", cyc, what);
  endtask

  // Wide enough for a whole codeword, a golden word and the latents of a frame
  task automatic check_eq(input string what, input code_t got, input code_t exp);
    checks++;
    if (got !== exp) fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, exp));
  endtask

  // REFERENCE FUNCTIONS
  // CRC-16 with polynomial 0x1021 and initial value 0xFFFF, no final XOR, bytes MSB first,
  // written byte-wise from a 256-entry table so that it shares no structure with the RTL.
  logic [15:0] crc_table[256];

  function automatic void build_crc_table();
    for (int b = 0; b < 256; b++) begin
      logic [15:0] r;
      r = 16'(b) << 8;
      for (int i = 0; i < 8; i++) r = r[15] ? ((r << 1) ^ 16'h1021) : (r << 1);
      crc_table[b] = r;
    end
  endfunction

  function automatic logic [15:0] ref_crc(input byte unsigned bytes[$]);
    logic [15:0] crc;
    crc = 16'hFFFF;
    foreach (bytes[i]) crc = (crc << 8) ^ crc_table[crc[15:8]^bytes[i]];
    return crc;
  endfunction

  function automatic logic [15:0] latent_crc(input latents_t l);
    byte unsigned bytes[$];
    for (int n = 0; n < LATENTS; n++) bytes.push_back(l[n]);
    return ref_crc(bytes);
  endfunction

  // Extended Hamming code of the interface specification over the low data_w bits
  function automatic code_t ref_code(input int data_w, input code_t data);
    code_t check;
    int ecc_w;
    int pos;
    ecc_w = ecc_width(data_w);
    check = '0;
    pos   = 2;
    for (int i = 0; i < data_w; i++) begin
      pos++;
      while ((pos & (pos - 1)) == 0) pos++;
      for (int j = 0; j < ecc_w - 1; j++) begin
        if (((pos >> j) & 1) != 0) check[j] ^= data[i];
      end
    end
    check[ecc_w-1] = (^data) ^ (^check);
    return data | (check << data_w);
  endfunction

  // Links at their reset setting: link l carries pair l mod 8 at step k
  function automatic link_t [IN_LINKS-1:0] ref_edge(input golden_word_t cells,
                                                    input gain_word_t gains);
    link_t [IN_LINKS-1:0] links;
    for (int j = 0; j < FE_CELLS; j++) begin
      int cell_value;
      int gain;
      int a;
      cell_value = int'(cells[j*CELL_W+:CELL_W]);
      gain = int'(gains[j*GAIN_ENTRY_W+:GAIN_W]);
      a = (cell_value * gain + 128) >> 8;
      if (a > 255) a = 255;
      if (gains[j*GAIN_ENTRY_W+GAIN_W]) a = 0;
      links[j/2][(j%2)*8+:8] = 8'(a);
      links[j/2+PAIRS][(j%2)*8+:8] = 8'(a);
    end
    return links;
  endfunction

  // MODEL STATE
  golden_word_t golden[FE_WORDS];
  gain_word_t gains[FE_WORDS];
  latents_t latents;
  int strobe_plan[int];
  int n_slot = 0;
  int n_displaced = 0;
  int n_pass = 0;
  int n_fail = 0;
  int n_refused = 0;
  int n_ce = 0;
  int n_ue = 0;
  int n_gain_ce = 0;
  int n_gain_ue = 0;
  int ce_pairs = 0;  // cycles in which both tables corrected a frame read
  int golden_words_left = 0;  // cycles left in which the gain stage takes a golden word
  int slot_cycle = -1;
  bit slot_strobe;
  token_t frames[int];  // by tag, the last frame read
  latents_t frame_latents[int];
  int golden_frames = 0;
  tag_t golden_frame_tag;
  bit golden_frame_bank;
  bit golden_frame_gap;
  link_t [IN_LINKS-1:0] edge_expect[int];

  // PIN DRIVER
  always @(negedge clk) begin
    fe_strobe <= strobe_plan.exists(cyc);
    fe_tag <= strobe_plan.exists(cyc) ? tag_t'(strobe_plan[cyc]) : tag_t'($urandom);
    for (int j = 0; j < FE_CELLS; j++) fe_cells[j*CELL_W+:CELL_W] <= CELL_W'($urandom);
  end

  // MONITORS
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (rst_n) begin
      n_slot += golden_slot;
      n_displaced += displaced;
      n_pass += pass;
      n_fail += fail_pulse;
      n_refused += refused;
      n_ce += golden_ce;
      n_ue += golden_ue;
      n_gain_ce += gain_ce;
      n_gain_ue += gain_ue;
      if (u_st.u_golden_table.i_frame_rd && u_st.u_golden_table.dec_single &&
          u_fe.u_gain_table.i_frame_rd && u_fe.u_gain_table.dec_single)
        ce_pairs++;
      // The front end reports the golden slot a cycle after it classifies the slot.
      if (golden_slot) begin
        slot_cycle  = cyc - 1;
        slot_strobe = displaced;
        for (int k = 0; k < FE_WORDS; k++) begin
          edge_expect[cyc+2+k] = ref_edge(golden[k], gains[k]);
        end
        golden_words_left = FE_WORDS;
      end
      // The golden words are in the word stage from the cycle of the report on. The self-test
      // reads word 0 before the slot, so its table read does not mark these cycles.
      if (golden_words_left > 0) begin
        if (raw_valid) fail("raw tap driven by a golden word");
        golden_words_left--;
      end
      if (edge_expect.exists(cyc)) begin
        if (edge_valid !== '1 || edge_data !== edge_expect[cyc])
          fail($sformatf(
               "golden edge word %0d: %h, model %h",
               cyc - slot_cycle - 3,
               edge_data,
               edge_expect[cyc]
               ));
      end
      if (frame_valid) begin
        frames[int'(frame.tag)] = '{
            valid: 1'b1,
            bank: frame.bank,
            tag: frame.tag,
            flags: frame.flags
        };
        frame_latents[int'(frame.tag)] = frame.latent;
        if (frame.flags.selftest) begin
          golden_frames++;
          golden_frame_bank = frame.bank;
          golden_frame_tag = frame.tag;
          golden_frame_gap = frame.flags.tag_gap;
        end
      end
      if (fe_mismatch || seq_mismatch || st_mismatch || egress_mismatch)
        fail("TMR mismatch without an upset");
    end
  end

  // HELPERS
  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic pulse_start();
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
  endtask

  // The refusal and result pulses leave from a register, one cycle after their cause.
  localparam int PULSE_LAT = 1;

  task automatic pulse_soft_reset();
    @(negedge clk);
    soft_reset = 1'b1;
    @(negedge clk);
    soft_reset = 1'b0;
  endtask

  task automatic write_golden(input int k, input golden_word_t data);
    @(negedge clk);
    host_we = 1'b1;
    host_idx = 2'(k);
    host_wdata = data;
    golden[k] = data;
    @(negedge clk);
    host_we = 1'b0;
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

  task automatic read_golden(input int k, input string what);
    @(negedge clk);
    host_rd  = 1'b1;
    host_idx = 2'(k);
    @(negedge clk);
    host_rd = 1'b0;
    check_eq({what, ": read not done after one cycle"}, host_rdone, 0);
    @(negedge clk);
    check_eq({what, ": read done"}, host_rdone, 1);
    check_eq({what, ": read data"}, host_rdata, golden[k]);
  endtask

  // REGISTER READS
  // The self-test and the monitor answer for i_addr from a read register in the cycle after
  // it, so a read presents the address for one clock edge and takes the answer after it.
  task automatic read_edge(input reg_addr_t a);
    addr = a;
    @(posedge clk);
    #1;
  endtask

  task automatic read_status(output reg_data_t value);
    read_edge(ADDR_SELFTEST_STATUS);
    value = st_rdata;
    check_eq("SELFTEST_STATUS hit", st_rhit, 1);
  endtask

  task automatic check_status(input int expected, input string what);
    reg_data_t value;
    read_status(value);
    check_eq({what, ": SELFTEST_STATUS"}, value, expected);
  endtask

  task automatic check_seen(input logic [15:0] expected, input string what);
    read_edge(ADDR_SIGNATURE_SEEN_LO);
    check_eq({what, ": SIGNATURE_SEEN low"}, st_rdata, expected[7:0]);
    read_edge(ADDR_SIGNATURE_SEEN_HI);
    check_eq({what, ": SIGNATURE_SEEN high"}, st_rdata, expected[15:8]);
  endtask

  task automatic check_counter(input reg_addr_t a, input int expected, input string what);
    int value;
    read_edge(a);
    value = mon_rdata;
    read_edge(a + 1);
    value = value | (mon_rdata << 8);
    check_eq(what, value, expected);
  endtask

  // Frames every II cycles from cycle first; a negative tag leaves the slot empty.
  task automatic plan_frames(input int first, input int tags[$]);
    foreach (tags[n]) begin
      if (tags[n] >= 0) strobe_plan[first+n*II] = tags[n];
    end
  endtask

  task automatic run_on();
    @(negedge clk);
    cfg.run_req = 1'b1;
    wait_cycles(3);
    check_eq("ARMED", state, SEQ_ARMED);
  endtask

  task automatic run_off();
    @(negedge clk);
    cfg.run_req = 1'b0;
    while (state != SEQ_CONFIG) @(negedge clk);
  endtask

  // A self-test in the middle of a run of frames; the command is given between slots.
  task automatic selftest_run(input int tags[$], input int command_slot, input string what,
                              output int slot_at);
    int c0;
    int slots_before;
    run_on();
    c0 = cyc + 3;
    plan_frames(c0, tags);
    slots_before = n_slot;
    while (cyc < c0 + command_slot * II + 5) @(negedge clk);
    pulse_start();
    while (cyc < c0 + tags.size() * II + EGRESS_STEP + 20) @(negedge clk);
    check_eq({what, ": one golden slot"}, n_slot, slots_before + 1);
    slot_at = (slot_cycle - c0 - 1) / II;
    run_off();
  endtask

  // TESTS
  task automatic test_crc_reference();
    byte unsigned text[$] = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
    check_eq("reference CRC of 123456789", ref_crc(text), 16'h29B1);
  endtask

  function automatic golden_code_t golden_code(input int k);
    case (k)
      0: return u_st.u_golden_table.u_ram.g_word[0].u_word.word_r;
      1: return u_st.u_golden_table.u_ram.g_word[1].u_word.word_r;
      2: return u_st.u_golden_table.u_ram.g_word[2].u_word.word_r;
      default: return u_st.u_golden_table.u_ram.g_word[3].u_word.word_r;
    endcase
  endfunction

  function automatic gain_code_t gain_code(input int k);
    case (k)
      0: return u_fe.u_gain_table.u_ram.g_word[0].u_word.word_r;
      1: return u_fe.u_gain_table.u_ram.g_word[1].u_word.word_r;
      2: return u_fe.u_gain_table.u_ram.g_word[2].u_word.word_r;
      default: return u_fe.u_gain_table.u_ram.g_word[3].u_word.word_r;
    endcase
  endfunction

  task automatic plant_golden(input int k, input golden_code_t flip);
    case (k)
      0: u_st.u_golden_table.u_ram.g_word[0].u_word.word_r ^= flip;
      1: u_st.u_golden_table.u_ram.g_word[1].u_word.word_r ^= flip;
      2: u_st.u_golden_table.u_ram.g_word[2].u_word.word_r ^= flip;
      default: u_st.u_golden_table.u_ram.g_word[3].u_word.word_r ^= flip;
    endcase
  endtask

  task automatic plant_gain(input int k, input gain_code_t flip);
    case (k)
      0: u_fe.u_gain_table.u_ram.g_word[0].u_word.word_r ^= flip;
      1: u_fe.u_gain_table.u_ram.g_word[1].u_word.word_r ^= flip;
      2: u_fe.u_gain_table.u_ram.g_word[2].u_word.word_r ^= flip;
      default: u_fe.u_gain_table.u_ram.g_word[3].u_word.word_r ^= flip;
    endcase
  endtask

  task automatic test_table();
    for (int k = 0; k < FE_WORDS; k++) begin
      golden_word_t data;
      gain_word_t   g;
      for (int j = 0; j < FE_W; j += 32) data[j+:32] = $urandom();
      for (int j = 0; j < GAIN_WORD_W; j += 16) g[j+:16] = 16'($urandom());
      for (int j = 0; j < FE_CELLS; j++) g[j*GAIN_ENTRY_W+GAIN_W] = ($urandom_range(7) == 0);
      write_golden(k, data);
      write_gain(k, g);
    end
    wait_cycles(1);
    for (int k = 0; k < FE_WORDS; k++) begin
      check_eq($sformatf("golden code %0d", k), golden_code(k), ref_code(FE_W, golden[k]));
      read_golden(k, $sformatf("golden word %0d", k));
    end
    check_eq("no error on clean reads", n_ce + n_ue, 0);
  endtask

  task automatic test_refuse_outside_run();
    int refused_before;
    refused_before = n_refused;
    pulse_start();
    wait_cycles(PULSE_LAT);
    check_eq("refused in CONFIG", n_refused, refused_before + 1);
    check_eq("STATUS bit 7 set", selftest_refused_sticky, 1);
    check_status(0, "after refusal in CONFIG");
    run_on();
    pulse_start();
    wait_cycles(PULSE_LAT);
    check_eq("refused in ARMED", n_refused, refused_before + 2);
    check_status(0, "after refusal in ARMED");
    run_off();
  endtask

  task automatic test_pass(input string what);
    int tags[$] = '{10, 11, 12, 13, 14, 15};
    int slot_at;
    int pass_before;
    logic [15:0] expected;
    expected = latent_crc(latents);
    signature[0] = expected;
    signature[1] = ~expected;
    pass_before = n_pass;
    selftest_run(tags, 2, what, slot_at);
    check_eq({what, ": slot after the command"}, slot_at, 3);
    check_eq({what, ": displaced strobe"}, slot_strobe, 1);
    check_eq({what, ": golden frame tag"}, golden_frame_tag, 13);
    check_eq({what, ": golden frame of bank 0"}, golden_frame_bank, 0);
    check_eq({what, ": golden frame without tag gap"}, golden_frame_gap, 0);
    check_eq({what, ": displaced frame absent"}, frames.exists(13) && !frames[13].flags.selftest,
             0);
    check_eq({what, ": next frame without tag gap"}, frames[14].flags.tag_gap, 0);
    check_eq({what, ": golden frame latents"}, frame_latents[13], latents);
    check_eq({what, ": pass pulse"}, n_pass, pass_before + 1);
    check_status(4'b0110, what);
    check_seen(expected, what);
  endtask

  task automatic test_fail();
    int tags[$] = '{20, 21, 22, 23, 24};
    int slot_at;
    int fail_before;
    logic [15:0] expected;
    expected = latent_crc(latents);
    signature[0] = expected ^ 16'h0100;
    signature[1] = expected;
    fail_before = n_fail;
    selftest_run(tags, 0, "signature fail", slot_at);
    check_eq("fail: slot after the command", slot_at, 1);
    check_eq("fail pulse", n_fail, fail_before + 1);
    check_status(4'b1010, "signature fail");
    check_seen(expected, "signature fail");
    signature[0] = expected;
    signature[1] = ~expected;
  endtask

  // The strobe of the golden slot is missing: the golden frame takes the expected tag
  task automatic test_missing_and_gap();
    int tags[$] = '{30, 31, -1, 33, 34};
    int slot_at;
    selftest_run(tags, 1, "missing strobe", slot_at);
    check_eq("missing: slot", slot_at, 2);
    check_eq("missing: no displaced strobe", slot_strobe, 0);
    check_eq("missing: golden frame tag", golden_frame_tag, 32);
    check_eq("missing: frame after it has a tag gap", frames[33].flags.tag_gap, 1);
    check_status(4'b0110, "missing strobe");

    // a displaced strobe with a tag gap gives the golden frame the gap flag
    tags = '{40, 41, 45, 46, 47};
    selftest_run(tags, 1, "displaced tag gap", slot_at);
    check_eq("displaced gap: golden frame tag", golden_frame_tag, 45);
    check_eq("displaced gap: golden frame flag", golden_frame_gap, 1);
    check_eq("displaced gap: next frame continues", frames[46].flags.tag_gap, 0);
  endtask

  task automatic test_busy_refused();
    int c0;
    int refused_before;
    reg_data_t value;
    run_on();
    c0 = cyc + 3;
    plan_frames(c0, '{50, 51, 52, 53, 54});
    while (cyc < c0 + II + 3) @(negedge clk);
    refused_before = n_refused;
    pulse_start();
    read_status(value);
    check_eq("busy after the command", value[SELFTEST_STATUS_BUSY], 1);
    pulse_start();
    wait_cycles(PULSE_LAT);
    check_eq("second command refused while pending", n_refused, refused_before + 1);
    while (cyc < c0 + 2 * II + 6) @(negedge clk);
    read_status(value);
    check_eq("busy with the golden frame in flight", value, 4'b0001);
    pulse_start();
    wait_cycles(PULSE_LAT);
    check_eq("second command refused while in flight", n_refused, refused_before + 2);
    while (cyc < c0 + 5 * II + EGRESS_STEP + 20) @(negedge clk);
    check_status(4'b0110, "after the refused commands");
    run_off();
  endtask

  // A run in bank 1: the golden frame leaves as a frame of bank 1 and is compared with the
  // SIGNATURE of bank 1 only.
  task automatic test_bank_signature();
    int tags[$] = '{110, 111, 112, 113};
    int slot_at;
    int pass_before;
    int fail_before;
    logic [15:0] expected;
    expected = latent_crc(latents);
    @(negedge clk);
    bank = 1'b1;
    base = mem_addr_t'(BANK_DEPTH);

    signature[0] = expected ^ 16'h0010;
    signature[1] = expected;
    pass_before = n_pass;
    selftest_run(tags, 0, "bank 1 signature pass", slot_at);
    check_eq("bank 1 pass: golden frame of bank 1", golden_frame_bank, 1);
    check_eq("bank 1 pass: frames of bank 1", frames[111].bank, 1);
    check_eq("bank 1 pass: pass pulse", n_pass, pass_before + 1);
    check_status(4'b0110, "bank 1 signature pass");
    check_seen(expected, "bank 1 signature pass");

    signature[0] = expected;
    signature[1] = expected ^ 16'h0010;
    fail_before = n_fail;
    tags = '{120, 121, 122, 123};
    selftest_run(tags, 0, "bank 1 against bank 0", slot_at);
    check_eq("bank 1 fail: golden frame of bank 1", golden_frame_bank, 1);
    check_eq("bank 1 fail: fail pulse", n_fail, fail_before + 1);
    check_status(4'b1010, "bank 1 against bank 0");
    check_seen(expected, "bank 1 against bank 0");

    @(negedge clk);
    bank = 1'b0;
    base = '0;
    signature[0] = expected;
    signature[1] = ~expected;
  endtask

  task automatic test_soft_reset_and_abandon();
    int c0;
    int pass_before;
    int frames_before;
    pass_before   = n_pass + n_fail;
    frames_before = golden_frames;

    // soft reset with the golden frame in flight: no result, status cleared
    run_on();
    c0 = cyc + 3;
    plan_frames(c0, '{60, 61, 62});
    while (cyc < c0 + 5) @(negedge clk);
    pulse_start();
    while (cyc < c0 + II + 8) @(negedge clk);
    pulse_soft_reset();
    check_status(0, "after a soft reset");
    check_counter(ADDR_CNT_DISPLACED, 0, "CNT_DISPLACED cleared by soft reset");
    while (cyc < c0 + 4 * II) @(negedge clk);
    check_eq("no golden frame after a soft reset", golden_frames, frames_before);
    run_off();

    // the run stops before the slot comes: the self-test is abandoned
    run_on();
    c0 = cyc + 3;
    plan_frames(c0, '{70, 71});
    while (cyc < c0 + 5) @(negedge clk);
    pulse_start();
    @(negedge clk);
    cfg.run_req = 1'b0;
    while (state != SEQ_CONFIG) @(negedge clk);
    check_status(0, "after an abandoned self-test");
    check_eq("no result without a golden frame", n_pass + n_fail, pass_before);
  endtask

  task automatic test_ecc();
    golden_code_t clean;
    int tags[$] = '{80, 81, 82, 83};
    int slot_at;
    int ce_before;
    int ue_before;

    // single error: corrected for the frame and written back
    clean = u_st.u_golden_table.u_ram.g_word[2].u_word.word_r;
    @(negedge clk);
    u_st.u_golden_table.u_ram.g_word[2].u_word.word_r = clean ^ (golden_code_t'(1) << 97);
    ce_before = n_ce;
    selftest_run(tags, 0, "single error", slot_at);
    check_status(4'b0110, "single error corrected");
    check_eq("single error written back", u_st.u_golden_table.u_ram.g_word[2].u_word.word_r,
             ref_code(FE_W, golden[2]));
    check_eq("single error reported once", n_ce, ce_before + 1);

    // double error: the self-test fails whatever the signature
    clean = u_st.u_golden_table.u_ram.g_word[1].u_word.word_r;
    @(negedge clk);
    u_st.u_golden_table.u_ram.g_word[1].u_word.word_r = clean ^ (golden_code_t'(1) << FE_W) ^ (golden_code_t'(1) << (FE_W + 3));
    ue_before = n_ue;
    tags = '{90, 91, 92, 93};
    selftest_run(tags, 0, "double error", slot_at);
    check_status(4'b1010, "double error fails");
    check_eq("double error reported", n_ue > ue_before, 1);
    check_eq("uncorrectable word kept", u_st.u_golden_table.u_ram.g_word[1].u_word.word_r,
             clean ^ (golden_code_t'(1) << FE_W) ^ (golden_code_t'(1) << (FE_W + 3)));
    write_golden(1, golden[1]);

    // single error in a check bit, found by the scrub without frames
    clean = u_st.u_golden_table.u_ram.g_word[3].u_word.word_r;
    @(negedge clk);
    u_st.u_golden_table.u_ram.g_word[3].u_word.word_r = clean ^ (golden_code_t'(1) << (FE_W + 5));
    ce_before = n_ce;
    wait_cycles(SCRUB_WAIT);
    check_eq("scrub wrote the corrected word back",
             u_st.u_golden_table.u_ram.g_word[3].u_word.word_r, ref_code(FE_W, golden[3]));
    check_eq("scrub correction reported once", n_ce, ce_before + 1);

    // host read of a word with a single error returns corrected data
    clean = u_st.u_golden_table.u_ram.g_word[0].u_word.word_r;
    @(negedge clk);
    u_st.u_golden_table.u_ram.g_word[0].u_word.word_r = clean ^ (golden_code_t'(1) << 5);
    ce_before = n_ce;
    read_golden(0, "host read of a corrected word");
    wait_cycles(1);
    check_eq("host read correction reported", n_ce, ce_before + 1);
    check_eq("host read wrote back", u_st.u_golden_table.u_ram.g_word[0].u_word.word_r,
             ref_code(FE_W, golden[0]));
  endtask

  // Every golden word and every gain word gets one error just before the golden slot. Golden
  // words 1 to 3 are read in the cycles of gain words 0 to 2, so in three cycles both
  // correctors fix a word, and golden word 0 is corrected by its read in the first cycle of
  // pending. The edge words are checked against the model by the monitor, and both tables
  // must hold clean codewords afterwards.
  task automatic test_slot_both_tables();
    int tags[$] = '{100, 101, 102, 103, 104};
    int c0;
    int ce_before;
    int gain_ce_before;
    int pairs_before;
    run_on();
    c0 = cyc + 3;
    plan_frames(c0, tags);
    while (cyc < c0 + II + 5) @(negedge clk);
    pulse_start();
    while (!take) @(negedge clk);
    ce_before = n_ce;
    gain_ce_before = n_gain_ce;
    pairs_before = ce_pairs;
    for (int k = 0; k < FE_WORDS; k++) begin
      plant_golden(k, golden_code_t'(1) << $urandom_range(0, GOLDEN_CODE_W - 1));
      plant_gain(k, gain_code_t'(1) << $urandom_range(0, GAIN_WORD_W + GAIN_ECC_W - 1));
    end
    while (cyc < c0 + tags.size() * II + EGRESS_STEP + 20) @(negedge clk);
    check_eq("both tables: one golden slot", golden_frames > 0, 1);
    check_eq("both tables: golden corrections", n_ce - ce_before, FE_WORDS);
    check_eq("both tables: gain corrections", n_gain_ce - gain_ce_before, FE_WORDS);
    check_eq("both tables: cycles with two corrections", ce_pairs - pairs_before,
             FE_WORDS - 1);
    check_status(4'b0110, "both tables");
    for (int k = 0; k < FE_WORDS; k++) begin
      check_eq($sformatf("both tables: golden word %0d written back", k), golden_code(k),
               ref_code(FE_W, golden[k]));
      check_eq($sformatf("both tables: gain word %0d written back", k), gain_code(k),
               ref_code(GAIN_WORD_W, gains[k]));
    end
    run_off();
  endtask

  // A host write in the cycle of a scrub write-back takes the write port. For the same word
  // the written data stays. For another word the error stays until the next scrub of it.
  task automatic test_write_races_scrub();
    golden_word_t fresh;
    int ce_before;
    for (int j = 0; j < FE_W; j += 32) fresh[j+:32] = $urandom();

    // same word
    while (!(u_st.u_golden_table.scrub_pending_r && u_st.u_golden_table.scrub_idx_r == 2'd1))
      @(negedge clk);
    plant_golden(1, golden_code_t'(1) << 40);
    ce_before = n_ce;
    host_we = 1'b1;
    host_idx = 2'd1;
    host_wdata = fresh;
    golden[1] = fresh;
    @(negedge clk);
    host_we = 1'b0;
    wait_cycles(2);
    check_eq("race, same word: scrub found the error", n_ce, ce_before + 1);
    check_eq("race, same word: host data kept", golden_code(1), ref_code(FE_W, fresh));

    // another word
    while (!(u_st.u_golden_table.scrub_pending_r && u_st.u_golden_table.scrub_idx_r == 2'd2))
      @(negedge clk);
    plant_golden(2, golden_code_t'(1) << 7);
    ce_before = n_ce;
    host_we = 1'b1;
    host_idx = 2'd3;
    host_wdata = golden[3];
    @(negedge clk);
    host_we = 1'b0;
    wait_cycles(2);
    check_eq("race, other word: scrub found the error", n_ce, ce_before + 1);
    check_eq("race, other word: write-back dropped", golden_code(2), ref_code(FE_W, golden[2]) ^
             (golden_code_t'(1) << 7));
    check_eq("race, other word: host word written", golden_code(3), ref_code(FE_W, golden[3]));
    wait_cycles(SCRUB_WAIT);
    check_eq("race, other word: next scrub corrects", golden_code(2), ref_code(FE_W, golden[2]));
    check_eq("race, other word: counted again", n_ce, ce_before + 2);
  endtask

  // A reset of one cycle, given while a host write is in flight, clears both tables through the
  // open gates. A host write in the first cycle after it lands, and a read returns it.
  task automatic test_reset_clears_tables();
    golden_word_t fresh;
    int ce_before;
    for (int j = 0; j < FE_W; j += 32) fresh[j+:32] = $urandom();
    @(negedge clk);
    host_we = 1'b1;
    host_idx = 2'd2;
    host_wdata = ~fresh;
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    host_idx = 2'd0;
    host_wdata = fresh;
    @(negedge clk);
    host_we = 1'b0;
    @(negedge clk);
    for (int k = 0; k < FE_WORDS; k++) begin
      golden[k] = '0;
      gains[k]  = '0;
    end
    golden[0] = fresh;
    for (int k = 1; k < FE_WORDS; k++) begin
      check_eq($sformatf("reset: golden word %0d cleared", k), golden_code(k), '0);
    end
    for (int k = 0; k < FE_WORDS; k++) begin
      check_eq($sformatf("reset: gain word %0d cleared", k), gain_code(k), '0);
    end
    check_eq("reset: write in the first cycle", golden_code(0), ref_code(FE_W, fresh));
    ce_before = n_ce;
    read_golden(0, "reset: read of the first write");
    read_golden(2, "reset: read of a cleared word");
    wait_cycles(1);
    check_eq("reset: no error after reset", n_ce, ce_before);
  endtask

  // SEQUENCE
  initial begin
    void'($urandom(SEED));
    build_crc_table();
    cfg = '0;
    cfg.ii = ii_t'(II);
    bank_cfg = '0;
    for (int b = 0; b < 2; b++) begin
      for (int l = 0; l < IN_LINKS; l++) link_cfg[b][l] = '{pair: PAIR_W'(l % PAIRS)};
      bank_cfg[b].egress_step = step_t'(EGRESS_STEP);
    end
    base = '0;
    for (int r = 0; r < ROWS; r++) egress_data[r] = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    // The sequencer zeroes the tile memories, one word a cycle, before CONFIG.
    wait_cycles(MEM_DEPTH + 3);
    check_eq("CONFIG", state, SEQ_CONFIG);

    test_crc_reference();
    test_table();
    test_refuse_outside_run();

    // The links hold one word each for the rest of the test, so both captures of row r take
    // it and every frame carries latents 4r+2c = low byte, 4r+2c+1 = high byte.
    for (int r = 0; r < ROWS; r++) begin
      egress_data[r] = link_t'($urandom());
      for (int c = 0; c < 2; c++) begin
        latents[4*r+2*c]   = egress_data[r][7:0];
        latents[4*r+2*c+1] = egress_data[r][15:8];
      end
    end
    test_pass("signature pass");
    test_fail();
    test_missing_and_gap();
    test_busy_refused();
    check_counter(ADDR_CNT_DISPLACED, 4, "CNT_DISPLACED");
    check_counter(ADDR_CNT_SELFTEST_PASS, 4, "CNT_SELFTEST_PASS");
    check_counter(ADDR_CNT_SELFTEST_FAIL, 1, "CNT_SELFTEST_FAIL");
    test_bank_signature();
    test_soft_reset_and_abandon();
    test_ecc();
    test_slot_both_tables();
    test_write_races_scrub();
    test_reset_clears_tables();

    $display("golden slots %0d, displaced %0d, pass %0d, fail %0d, refused %0d, ce %0d, ue %0d",
             n_slot, n_displaced, n_pass, n_fail, n_refused, n_ce, n_ue);
    if (errors == 0) begin
      $display("PASS tb_selftest (%0d checks)", checks);
      $finish;
    end else begin
      $display("FAIL tb_selftest (%0d of %0d checks failed)", errors, checks);
      $fatal(1, "tb_selftest failed");
    end
  end

  // WATCHDOG
  // A count of cycles, about 25 times the length of the test, because the unit build has no
  // timescale and a delay in time units would run for millions of cycles.
  initial begin
    repeat (100000) @(posedge clk);
    $display("FAIL tb_selftest cycle watchdog at cycle %0d", cyc);
    $fatal(1, "tb_selftest cycle watchdog");
  end

endmodule
