module tb_uplink;

  import rp_pkg::*;

  localparam int FRAMES = 600;
  localparam int CAPTURE_TO_READ = 1 + ALARM_LAT;  // first capture to the token read
  localparam int READ_TO_HEADER = 2;  // token read to the uplink header, through the frame register

  logic                     clk;
  logic                     rst_n;
  logic          [ROWS-1:0] egress_valid;
  link_t         [ROWS-1:0] egress_data;
  logic          [     1:0] eg_cap;
  logic                     tok_rd;
  token_t                   token;
  logic                     frame_valid;
  latent_frame_t            frame;
  logic          [    31:0] up_data;
  logic                     up_valid;
  logic                     up_first;
  logic                     soft_reset;
  logic                     up_mismatch;
  logic                     egress_mismatch;

  rp_egress u_egress (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_soft_reset  (soft_reset),
      .i_egress_valid(egress_valid),
      .i_egress_data (egress_data),
      .i_eg_cap      (eg_cap),
      .i_tok_rd      (tok_rd),
      .i_token       (token),
      .o_frame_valid (frame_valid),
      .o_frame       (frame),
      .o_tmr_mismatch(egress_mismatch)
  );

  rp_uplink_fmt u_uplink (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_soft_reset  (soft_reset),
      .i_frame_valid (frame_valid),
      .i_frame       (frame),
      .o_up_data     (up_data),
      .o_up_valid    (up_valid),
      .o_up_first    (up_first),
      .o_tmr_mismatch(up_mismatch)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // EXPECTED WORDS
  // Each packet is queued with the cycle of its header.
  typedef struct {
    int          cycle;
    logic [31:0] data;
    logic        first;
  } up_word_t;

  up_word_t expected       [$];
  int       cycle = 0;
  int       errors = 0;
  int       packets = 0;
  int       words_seen = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 30) $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  // Header: 0xA5, tag, eleven zero bits, the bank, flags (bit 0 invalid, 1 ECC, 2 tag gap,
  // 3 self-test). Latent word n carries latents 4n to 4n+3, lowest in the low byte.
  int bank_packets[2] = '{0, 0};

  task automatic expect_packet(input int read_cycle, input token_t tok,
                               input logic [LATENTS-1:0][7:0] latents);
    up_word_t w;
    logic [3:0] flags;
    if (!tok.valid) fail("packet expected for an empty token");
    flags = {tok.flags.selftest, tok.flags.tag_gap, tok.flags.ecc, tok.flags.invalid};
    w     = '{read_cycle + READ_TO_HEADER, {8'hA5, tok.tag, 11'h000, tok.bank, flags}, 1'b1};
    expected.push_back(w);
    bank_packets[tok.bank]++;
    for (int n = 0; n < 4; n++) begin
      logic [31:0] data;
      for (int m = 0; m < 4; m++) data[8*m+:8] = tok.flags.invalid ? 8'h00 : latents[4*n+m];
      w = '{read_cycle + READ_TO_HEADER + 1 + n, data, 1'b0};
      expected.push_back(w);
    end
    packets++;
  endtask

  // STIMULUS
  // Capture c of link r carries latents 4r+2c (low byte) and 4r+2c+1; an undriven link
  // reads as zero.
  int                        next_capture;
  int                        read_cycle;
  token_t                    pending_token;
  logic   [LATENTS-1:0][7:0] pending_latents;
  int                        frames_sent = 0;
  int                        empty_slots = 0;
  int                        soft_resets = 0;
  int                        packets_cut = 0;
  int                        frames_dropped = 0;
  int                        dropped_at_read = 0;
  int                        dropped_leaving = 0;

  // A soft reset in cycle now clears the uplink at the end of the cycle, so no word of a
  // packet leaves after it, and drops the frame whose captures, read or frame register it
  // meets. Between the captures and the read the sequencer has already cleared the token. In
  // the read cycle the token still comes, and the egress must drop it (see drive).
  task automatic apply_soft_reset(input int now);
    int kept;
    bit first_removed;
    kept = 0;
    first_removed = 1;
    soft_resets++;
    while (expected.size() > kept) begin
      if (expected[kept].cycle > now) begin
        if (first_removed && !expected[kept].first) packets_cut++;
        if (expected[kept].first) begin
          frames_dropped++;
          dropped_leaving++;
        end
        first_removed = 0;
        expected.delete(kept);
      end else begin
        kept++;
      end
    end
    if (now >= next_capture && now < read_cycle && pending_token.valid) begin
      pending_token.valid = 1'b0;
      frames_dropped++;
    end
  endtask

  task automatic drive(input int now);
    soft_reset = ($urandom_range(119) == 0);
    if (soft_reset) apply_soft_reset(now);
    egress_valid = 4'($urandom());
    for (int r = 0; r < ROWS; r++) egress_data[r] = link_t'($urandom());
    eg_cap = '0;
    tok_rd = 1'b0;
    token  = token_t'($urandom());

    for (int c = 0; c < 2; c++) begin
      if (now == next_capture + c) begin
        eg_cap[c] = 1'b1;
        if ($urandom_range(7) == 0) egress_valid[$urandom_range(ROWS-1)] = 1'b0;
        for (int r = 0; r < ROWS; r++) begin
          pending_latents[4*r+2*c]   = egress_valid[r] ? egress_data[r][7:0] : 8'h00;
          pending_latents[4*r+2*c+1] = egress_valid[r] ? egress_data[r][15:8] : 8'h00;
        end
      end
    end

    if (now == read_cycle) begin
      tok_rd = 1'b1;
      token  = pending_token;
      if (token.valid && soft_reset) begin
        frames_dropped++;
        dropped_at_read++;
      end
      else if (token.valid) expect_packet(now, token, pending_latents);
      else empty_slots++;
      frames_sent++;
    end
  endtask

  task automatic schedule_next(input int now);
    int gap;
    if (now != read_cycle || frames_sent >= FRAMES) return;
    gap                         = (frames_sent % 10 == 0) ? 8 : 8 + $urandom_range(30);
    next_capture                = now + gap - CAPTURE_TO_READ;
    read_cycle                  = now + gap;
    pending_token               = token_t'($urandom());
    pending_token.valid         = ($urandom_range(9) != 0);
    pending_token.flags.invalid = ($urandom_range(5) == 0);
  endtask

  task automatic check(input int now);
    up_word_t w;
    if (expected.size() > 0 && expected[0].cycle == now) begin
      w = expected.pop_front();
      words_seen++;
      if (!up_valid) fail("uplink word missing");
      else if (up_data != w.data || up_first != w.first) begin
        fail($sformatf(
             "uplink %h first %0b, expected %h first %0b", up_data, up_first, w.data, w.first));
      end
    end else if (up_valid || up_first) begin
      fail($sformatf("unexpected uplink word %h", up_data));
    end
  endtask

  // CONTROL UPSETS
  // One bit of one copy of the packet control or of the egress frame valid is inverted between
  // two edges. The packet checks above must see no difference, and the mismatch must show in
  // the same cycle.
  localparam int UPSET_GAP = 13;
  localparam int CTL_W = $bits(u_uplink.ctl);

  int upsets = 0;
  int upsets_in_packet = 0;
  int upsets_on_frame = 0;

  task automatic upset_control();
    int copy_sel = $urandom_range(0, 2);
    int bit_sel = $urandom_range(0, CTL_W - 1);
    if ($urandom_range(3) == 0) begin
      if (frame_valid) upsets_on_frame++;
      case (copy_sel)
        0: u_egress.u_valid.copy0_r = ~u_egress.u_valid.copy0_r;
        1: u_egress.u_valid.copy1_r = ~u_egress.u_valid.copy1_r;
        default: u_egress.u_valid.copy2_r = ~u_egress.u_valid.copy2_r;
      endcase
      #1;
      if (!egress_mismatch) fail($sformatf("upset of frame valid copy %0d not reported", copy_sel));
    end else begin
      if (u_uplink.ctl.count != '0 || u_uplink.ctl.valid) upsets_in_packet++;
      case (copy_sel)
        0: u_uplink.u_ctl.copy0_r[bit_sel] = ~u_uplink.u_ctl.copy0_r[bit_sel];
        1: u_uplink.u_ctl.copy1_r[bit_sel] = ~u_uplink.u_ctl.copy1_r[bit_sel];
        default: u_uplink.u_ctl.copy2_r[bit_sel] = ~u_uplink.u_ctl.copy2_r[bit_sel];
      endcase
      #1;
      if (!up_mismatch)
        fail($sformatf("upset of copy %0d bit %0d not reported", copy_sel, bit_sel));
    end
    upsets++;
  endtask

  initial begin
    void'($urandom(32'd815));
    rst_n               = 1'b0;
    soft_reset          = 1'b0;
    next_capture        = 20;
    read_cycle          = 20 + CAPTURE_TO_READ;
    pending_token       = token_t'($urandom());
    pending_token.valid = 1'b1;
    drive(0);
    soft_reset = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    while (frames_sent < FRAMES || expected.size() > 0) begin
      @(posedge clk);
      #1;
      cycle++;
      drive(cycle);
      schedule_next(cycle);
      #3;
      check(cycle);
      if (up_mismatch || egress_mismatch) fail("mismatch without an upset");
      if (cycle % UPSET_GAP == 0) upset_control();
      if (cycle > 100 * FRAMES) begin
        fail("stimulus did not finish");
        break;
      end
    end

    if (packets < FRAMES / 2) fail($sformatf("only %0d packets", packets));
    if (bank_packets[0] < FRAMES / 8 || bank_packets[1] < FRAMES / 8)
      fail($sformatf("packets of bank 0 %0d, of bank 1 %0d", bank_packets[0], bank_packets[1]));
    $display("packets of bank 0 %0d, of bank 1 %0d", bank_packets[0], bank_packets[1]);
    if (upsets_in_packet < 100)
      fail($sformatf("only %0d control upsets in packets", upsets_in_packet));
    if (upsets_on_frame == 0) fail("no upset of the frame valid while a frame left");
    $display("control upsets %0d, %0d of them in packets, %0d on a leaving frame", upsets,
             upsets_in_packet, upsets_on_frame);
    if (packets_cut == 0 || frames_dropped == 0)
      fail("no packet cut or frame dropped by a soft reset");
    if (dropped_at_read == 0 || dropped_leaving == 0)
      fail("no soft reset in a read cycle or in the cycle a frame leaves the egress");
    $display("soft resets %0d, packets cut %0d, frames dropped %0d (%0d in the read cycle, %0d leaving)",
             soft_resets, packets_cut, frames_dropped, dropped_at_read, dropped_leaving);
    if (errors == 0) begin
      $display("PASS tb_uplink: %0d packets, %0d empty slots, %0d words", packets, empty_slots,
               words_seen);
      $finish;
    end else begin
      $display("FAIL tb_uplink: %0d errors", errors);
      $fatal(1, "tb_uplink failed");
    end
  end

endmodule
