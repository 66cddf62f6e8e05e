package rp_scoreboard_pkg;

  import rp_pkg::*;

  import "DPI-C" function int rp_model_load(input string path);
  import "DPI-C" function void rp_model_frame(input int cells[CELLS], output int latents[LATENTS]);
  import "DPI-C" function int rp_model_layers();
  import "DPI-C" function int rp_model_relu(input int layer, input int channel);

  localparam logic [7:0] HEADER_MARK = 8'hA5;
  localparam int FLAG_INVALID = 0;
  localparam int FLAG_ECC = 1;
  localparam int FLAG_TAG_GAP = 2;
  localparam int FLAG_SELFTEST = 3;

  class rp_frame;
    int unsigned seq;
    logic [TAG_W-1:0] tag;
    longint strobe;  // cycle 0
    logic [3:0] flags;
    logic [3:0] care;  // flag bits that are compared
    logic [ACT_W-1:0] latent[LATENTS];
  endclass

  class rp_scoreboard;

    // SCHEDULE CONSTANTS
    int ii;
    int egress_periods;
    int egress_step;
    int latency_formula;  // last input word to last latent word
    int cap1_offset;  // cycle 0 to the second egress capture
    int timeout;

    // STATE
    rp_frame pending[$];
    longint ecc_exec[$];  // execution cycles of uncorrectable words
    int unsigned next_seq;
    logic [TAG_W-1:0] last_tag;
    bit first_after_arm;
    int unsigned arm_seq;  // first frame after the latest ARMED
    int latency;
    int passed;
    int failed;
    int packets;
    int accepted;
    int ecc_flagged;

    function new();
      latency = -1;
      first_after_arm = 1;
    endfunction

    function void configure(int period, int periods, int step);
      ii = period;
      egress_periods = periods;
      egress_step = step;
      cap1_offset = START_LAT + ii * egress_periods + egress_step + 1;
      latency_formula = cap1_offset + ALARM_LAT + 1 + 4 - (FE_WORDS - 1);
      timeout = latency_formula + 2 * ii;
    endfunction

    // CHECK BOOKKEEPING
    function void check(bit ok, string what);
      if (ok) passed++;
      else begin
        failed++;
        $display("ERROR: %s", what);
      end
    endfunction

    function void arm();
      first_after_arm = 1;
      arm_seq = next_seq;
    endfunction

    // EXPECTED FRAMES
    function rp_frame add_frame(logic [TAG_W-1:0] tag, int cells[CELLS], longint strobe);
      rp_frame f = new();
      int latents[LATENTS];

      rp_model_frame(cells, latents);
      f.seq = next_seq++;
      f.tag = tag;
      f.strobe = strobe;
      f.care = 4'b1111;
      f.flags = '0;
      f.flags[FLAG_TAG_GAP] = !first_after_arm && tag != last_tag + 8'd1;
      foreach (latents[n]) f.latent[n] = latents[n][ACT_W-1:0];
      first_after_arm = 0;
      last_tag = tag;
      accepted++;
      pending.push_back(f);
      return f;
    endfunction

    function void set_invalid(rp_frame f);
      f.flags[FLAG_INVALID] = 1;
      foreach (f.latent[n]) f.latent[n] = '0;
    endfunction

    // A configure request in cycle t invalidates every frame whose token is live
    function int invalidate_in_flight(longint t);
      int count = 0;
      foreach (pending[i])
        if (pending[i].strobe + 1 <= t && t <= pending[i].strobe + cap1_offset + ALARM_LAT) begin
          set_invalid(pending[i]);
          count++;
        end
      return count;
    endfunction

    function void add_ecc_execution(longint e);
      ecc_exec.push_back(e);
    endfunction

    // Reset drops every frame in flight without a packet
    function void flush();
      pending.delete();
    endfunction

    // ECC flag of a frame: 1 set, 0 clear, -1 either
    function int ecc_expected(rp_frame f);
      int result = 0;
      foreach (ecc_exec[i]) begin
        longint e = ecc_exec[i];
        if (e == f.strobe) result = result == 1 ? 1 : -1;
        else if (e > f.strobe && e <= f.strobe + cap1_offset) result = 1;
      end
      return result;
    endfunction

    // UPLINK PACKETS
    function bit latents_match(logic [31:0] words[5], rp_frame f);
      for (int n = 0; n < LATENTS; n++) if (words[1+n/4][8*(n%4)+:8] !== f.latent[n]) return 0;
      return 1;
    endfunction

    function void packet(logic [31:0] words[5], longint last_cycle);
      logic [TAG_W-1:0] tag = words[0][23:16];
      logic [3:0] flags = words[0][3:0];
      logic [3:0] care;
      logic [3:0] expect_flags;
      rp_frame f;
      int index = -1;
      int ecc;
      int seen_latency;
      bit latents_ok;
      string text;

      packets++;
      if (flags[FLAG_ECC]) ecc_flagged++;
      check(words[0][31:24] == HEADER_MARK, $sformatf("header marker %h at cycle %0d", words[0][31:24], last_cycle - 4));
      check(words[0][15:4] == '0, $sformatf("header reserved bits %h at cycle %0d", words[0][15:4], last_cycle - 4));

      foreach (pending[i])
        if (pending[i].tag == tag) begin
          index = i;
          break;
        end
      if (index < 0) begin
        check(0, $sformatf("unexpected packet tag %0d flags %b at cycle %0d", tag, flags, last_cycle - 4));
        return;
      end
      check(index == 0, $sformatf("packet tag %0d overtakes %0d older frame(s)", tag, index));
      f = pending[index];
      pending.delete(index);

      care = f.care;
      expect_flags = f.flags;
      ecc = ecc_expected(f);
      if (ecc < 0) care[FLAG_ECC] = 0;
      else expect_flags[FLAG_ECC] = ecc[0];
      if (f.seq == arm_seq)
        check((flags & care) == (expect_flags & care) && latents_match(words, f),
              $sformatf("first frame after ARMED, tag %0d, is wrong", tag));
      check((flags & care) == (expect_flags & care),
            $sformatf("frame %0d tag %0d (strobe cycle %0d): flags %b, expected %b (mask %b)", f.seq, tag, f.strobe,
                      flags, expect_flags, care));

      // Latents of a frame hit by an uncorrectable error are not defined
      if (!(flags[FLAG_ECC] && !expect_flags[FLAG_INVALID])) begin
        latents_ok = latents_match(words, f);
        if (!latents_ok) begin
          text = "";
          for (int n = 0; n < LATENTS; n++)
            text = {text, $sformatf(" %0d:%h/%h", n, words[1+n/4][8*(n%4)+:8], f.latent[n])};
          $display("frame %0d tag %0d latents seen/expected:%s", f.seq, tag, text);
        end
        check(latents_ok, $sformatf("frame %0d tag %0d (strobe cycle %0d): latents differ from the model", f.seq, tag,
                                    f.strobe));
      end

      seen_latency = int'(last_cycle - (f.strobe + FE_WORDS - 1));
      if (latency < 0) begin
        latency = seen_latency;
        check(latency == latency_formula, $sformatf("latency %0d cycles, schedule gives %0d", latency, latency_formula));
      end else
        check(seen_latency == latency, $sformatf("frame %0d tag %0d: latency %0d cycles, earlier frames %0d", f.seq,
                                                 tag, seen_latency, latency));
    endfunction

    // Frames whose packet is overdue are missing
    function void tick(longint cycle);
      while (pending.size() > 0 && cycle > pending[0].strobe + FE_WORDS - 1 + timeout) begin
        check(0, $sformatf("missing packet for frame %0d tag %0d (strobe cycle %0d)", pending[0].seq, pending[0].tag,
                           pending[0].strobe));
        void'(pending.pop_front());
      end
    endfunction

    function int report(string test);
      foreach (pending[i])
        check(0, $sformatf("no packet for frame %0d tag %0d (strobe cycle %0d) at the end", pending[i].seq,
                           pending[i].tag, pending[i].strobe));
      pending.delete();
      $display("%s: %0d frames accepted, %0d packets (%0d with the ECC flag), latency %0d cycles", test, accepted,
               packets, ecc_flagged, latency);
      $display("%s: %0d passed, %0d failed", test, passed, failed);
      return failed;
    endfunction

  endclass

  rp_scoreboard sb;

endpackage
