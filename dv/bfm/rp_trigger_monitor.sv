package rp_trigger_pkg;

  import rp_pkg::*;
  import rp_scoreboard_pkg::*;

  localparam int RAW_WORDS = 40;
  localparam int PACKET_WORDS = RAW_WORDS + 2;
  localparam int TRIG_FLAGS_W = 5;
  localparam int FLAG_OVERFLOW = 4;
  localparam int LATENCY_LIMIT = 96;  // last input word to o_trig_valid
  localparam int RAW_SLACK = 8;  // cycles a decision waits for the readout events before it
  localparam int DERAND_DEPTH = 16;
  localparam int ROW_WORDS = 10;  // readout words of one store row
  localparam int READOUT_LEAD = 8;  // trigger output to the header at an idle readout, and one more

  // Trailer outcomes of a planted store fault
  localparam int ECC_NONE = 0;
  localparam int ECC_SINGLE_MAYBE = 1;
  localparam int ECC_DOUBLE_MAYBE = 2;
  localparam int ECC_DOUBLE = 3;

  import "DPI-C" function int rp_model_self_check();
  import "DPI-C" function void rp_model_trig_config(input int means[LATENTS], input int weights[LATENTS],
                                                    input int shift, input int threshold, input int prescale,
                                                    input int latent_signed);
  import "DPI-C" function longint rp_model_score_sum(input int latents[LATENTS]);
  import "DPI-C" function int rp_model_trig_decide(input int latents[LATENTS], input int flags, output int score,
                                                   output int pass, output int phase);
  import "DPI-C" function void rp_model_trig_reset();
  import "DPI-C" function void rp_model_raw_arrive(input int tag, input longint strobe_cycle, input int cells[CELLS]);
  import "DPI-C" function void rp_model_raw_header(input longint cycle);
  import "DPI-C" function void rp_model_raw_trailer(input longint cycle);
  import "DPI-C" function int rp_model_raw_overflow(input longint decision_cycle, input int trigger_bit);
  import "DPI-C" function void rp_model_raw_apply(input longint decision_cycle, input int flags, input int trigger_bit);
  import "DPI-C" function void rp_model_raw_drop();
  import "DPI-C" function int rp_model_raw_packet(output int words[1+RAW_WORDS]);
  import "DPI-C" function int rp_model_raw_queued();
  import "DPI-C" function int rp_model_trig_phase();

  class rp_trig_out;
    longint cycle;
    logic bit_out;
    logic [TAG_W-1:0] tag;
    logic [7:0] score;
    logic [TRIG_FLAGS_W-1:0] flags;
  endclass

  class rp_packet;
    longint read_from;  // first cycle in which the readout may hold rows of the packet
    longint cycle;  // trailer transfer
    logic [15:0] word[PACKET_WORDS];
  endclass

  class rp_trigger_scoreboard;

    // SCORER CONFIGURATION
    int mean[LATENTS];
    int weight[LATENTS];
    int shift;
    int threshold;
    int prescale;
    bit latent_signed;

    // STATE
    rp_trig_out outputs[$];
    rp_packet packets[$];
    longint last_output;
    int latency;
    int latency_min;
    int latency_max;
    logic [TAG_W-1:0] queued_tags[$];  // frames queued for readout, oldest first
    rp_frame queued_frames[$];
    int ecc_expect[int];  // tag -> ECC_* outcome of a planted store fault, for its next packet
    logic [CELLS*CELL_W-1:0] raw_seen[int];  // tag -> raw frame at the pins

    // TALLIES SINCE THE LAST RESET
    int outputs_seen;
    int triggers;
    int passed_frames;
    int overflows;
    int packets_seen;
    int packets_corrected;
    int packets_uncorrected;
    int doubles_read;
    int flag_count[TRIG_FLAGS_W];

    // COVERAGE
    int phase_seen[$];
    int pass_seen[$];
    int kept_seen[$];

    function new();
      latency = -1;
      latency_min = -1;
      latency_max = -1;
      last_output = -1;
    endfunction

    function void configure(int means[LATENTS], int weights[LATENTS], int score_shift, int score_threshold,
                            int prescale_value, bit is_signed);
      mean = means;
      weight = weights;
      shift = score_shift;
      threshold = score_threshold;
      prescale = prescale_value;
      latent_signed = is_signed;
      rp_model_trig_config(mean, weight, shift, threshold, prescale, int'(latent_signed));
    endfunction

    // Hard reset: frames in flight and the readout are lost
    function void flush();
      outputs.delete();
      packets.delete();
      ecc_expect.delete();
      queued_tags.delete();
      queued_frames.delete();
      rp_model_trig_reset();
      last_output = -1;
      outputs_seen = 0;
      triggers = 0;
      passed_frames = 0;
      overflows = 0;
      packets_seen = 0;
      packets_corrected = 0;
      packets_uncorrected = 0;
      foreach (flag_count[b]) flag_count[b] = 0;
      raw_seen.delete();
    endfunction

    // Soft reset: the records, prescale count and readout restart, the counters keep counting
    function void soft_reset();
      packets.delete();
      queued_tags.delete();
      queued_frames.delete();
      ecc_expect.delete();
      rp_model_trig_reset();
    endfunction

    // Readout header bits 5:0 of a decision: the output's flags and the frame's bank
    function int header_flags(rp_trig_out o, rp_frame f);
      return int'(o.flags) | (f.bank << rp_reg_pkg::READOUT_HEADER_BANK);
    endfunction

    // EVENTS FROM THE MONITORS
    function void arrive(logic [TAG_W-1:0] tag, longint strobe, int cells[CELLS]);
      foreach (cells[j]) raw_seen[int'(tag)][CELL_W*j+:CELL_W] = CELL_W'(cells[j]);
      rp_model_raw_arrive(int'(tag), strobe, cells);
    endfunction

    function void output_seen(rp_trig_out o);
      if (last_output >= 0)
        sb.check(o.cycle - last_output >= II_MIN_DEFAULT, $sformatf("trigger outputs at cycles %0d and %0d",
                                                                    last_output, o.cycle));
      last_output = o.cycle;
      outputs.push_back(o);
    endfunction

    function void header_seen(longint cycle);
      rp_model_raw_header(cycle);
    endfunction

    function void trailer_seen(longint cycle);
      rp_model_raw_trailer(cycle);
    endfunction

    function void packet_seen(rp_packet p);
      packets.push_back(p);
    endfunction

    // DECISIONS
    function void decide(rp_trig_out o);
      rp_frame f;
      int index = -1;
      int latents[LATENTS];
      int score;
      int pass;
      int phase;
      int keep;
      int ecc;
      int overflow;
      int seen_latency;
      logic [TRIG_FLAGS_W-1:0] expect_flags;
      logic [TRIG_FLAGS_W-1:0] care;
      bit golden;
      string where;

      outputs_seen++;
      where = $sformatf("tag %0d at cycle %0d", o.tag, o.cycle);
      foreach (sb.pending[i])
        if (sb.pending[i].tag == o.tag) begin
          index = i;
          break;
        end
      // An output with a tag of no accepted frame is either the oldest frame's own decision with a
      // corrupted tag, in that frame's cycle, or an upset of the output register alone
      if (index < 0) begin
        string text = $sformatf("trigger output %s, flags %b, without an accepted frame", where, o.flags);
        if (sb.pending.size() > 0 && o.cycle == sb.decision_cycle(sb.pending[0]) &&
            sb.tolerate_until(sb.pending[0], o.cycle, text, UNITS_DECISION)) begin
          f = sb.pending.pop_front();
          foreach (latents[n]) latents[n] = int'(f.latent[n]);
          void'(rp_model_trig_decide(latents, int'(f.flags), score, pass, phase));
          rp_model_raw_apply(o.cycle, header_flags(o, f), int'(o.bit_out));
          // The counters see the output as it left, so the tallies take it too
          tally(o, 0);
        end else if (!sb.tolerate_output(UNIT_DECISION, o.cycle, text)) begin
          sb.check(0, text);
          rp_model_raw_apply(o.cycle, int'(o.flags), int'(o.bit_out));
        end
        return;
      end
      sb.check(index == 0, $sformatf("trigger output %s overtakes %0d older frame(s)", where, index));
      while (index > 0) begin
        miss(sb.pending.pop_front(), o.cycle);
        index--;
      end
      f = sb.pending.pop_front();
      sb.deferring = 1;

      // The golden frame takes the place of one front-end frame and keeps its tag
      golden = o.flags[FLAG_SELFTEST] && sb.golden_armed && f.strobe >= sb.golden_from && f.strobe <= sb.golden_to;
      if (golden) begin
        sb.golden_armed = 0;
        sb.golden_packets++;
        f.flags[FLAG_SELFTEST] = 1;
        f.latent = sb.golden_latent;
        $display("self-test decision tag %0d in the slot of strobe cycle %0d", o.tag, f.strobe);
      end

      // Flags
      care = '1;
      expect_flags = '0;
      expect_flags[FLAG_INVALID] = f.flags[FLAG_INVALID];
      expect_flags[FLAG_TAG_GAP] = f.flags[FLAG_TAG_GAP];
      expect_flags[FLAG_SELFTEST] = golden;
      ecc = sb.ecc_expected(f);
      if (ecc < 0) care[FLAG_ECC] = 0;
      else expect_flags[FLAG_ECC] = ecc[0];

      // Score and decision
      foreach (latents[n]) latents[n] = int'(f.latent[n]);
      keep = rp_model_trig_decide(latents, int'(expect_flags), score, pass, phase);
      phase_seen.push_back(phase);
      if (golden && sb.golden_free) begin
        pass_seen.push_back(-1);
        sb.check(o.bit_out == 0, $sformatf("%s: trigger bit 1 on a self-test frame", where));
      end else if (!f.flags[FLAG_INVALID] && !o.flags[FLAG_ECC]) begin
        pass_seen.push_back(pass);
        sb.check(o.score == 8'(score), $sformatf("%s: score %0d, expected %0d (sum %0d)", where, o.score, score,
                                                 rp_model_score_sum(latents)));
        sb.check(o.bit_out == keep[0], $sformatf("%s: trigger bit %0d, expected %0d (score %0d, prescale count %0d)",
                                                 where, o.bit_out, keep, score, phase));
      end else begin
        pass_seen.push_back(-1);
        if (f.flags[FLAG_INVALID]) sb.check(o.bit_out == 0, $sformatf("%s: trigger bit 1 on an invalid frame", where));
        else if (phase != 0) sb.check(o.bit_out == 0, $sformatf("%s: trigger bit 1 at prescale count %0d", where, phase));
      end
      kept_seen.push_back(int'(o.bit_out));

      // Overflow from the store and derandomizer occupancy, given the readout handshakes at the port
      if (golden) begin
        overflow = 0;
        rp_model_raw_drop();
      end else begin
        overflow = rp_model_raw_overflow(o.cycle, int'(o.bit_out));
        sb.check(overflow >= 0, $sformatf("%s: no raw record for the decision", where));
        if (overflow < 0) care[FLAG_OVERFLOW] = 0;
      end
      expect_flags[FLAG_OVERFLOW] = overflow == 1;
      sb.check((o.flags & care) == (expect_flags & care), $sformatf("%s: flags %b, expected %b (mask %b)", where,
                                                                    o.flags, expect_flags, care));
      if (!golden) begin
        if (o.bit_out && !o.flags[FLAG_OVERFLOW]) begin
          queued_tags.push_back(o.tag);
          queued_frames.push_back(f);
        end else ecc_expect.delete(int'(o.tag));
        rp_model_raw_apply(o.cycle, header_flags(o, f), int'(o.bit_out));
      end

      // Latency from the last input word. A schedule whose egress is later than the limit allows
      // cannot meet it, so such a case checks the specification's latency alone.
      seen_latency = int'(o.cycle - (f.strobe + FE_WORDS - 1));
      sb.check(seen_latency == schedule_latency(), $sformatf("%s: trigger latency %0d cycles, schedule gives %0d",
                                                             where, seen_latency, schedule_latency()));
      if (latency < 0) begin
        latency = seen_latency;
        latency_min = seen_latency;
        latency_max = seen_latency;
        if (schedule_latency() <= LATENCY_LIMIT)
          sb.check(latency <= LATENCY_LIMIT, $sformatf("trigger latency %0d cycles, limit %0d", latency,
                                                       LATENCY_LIMIT));
        else
          $display("trigger latency limit of %0d cycles not checked: the schedule gives %0d", LATENCY_LIMIT,
                   schedule_latency());
      end else begin
        if (seen_latency < latency_min) latency_min = seen_latency;
        if (seen_latency > latency_max) latency_max = seen_latency;
      end

      settle(f, o.cycle, UNITS_DECISION);

      tally(o, golden);
      foreach (flag_count[b]) if (o.flags[b]) flag_count[b]++;
    endfunction

    // Counter tallies of one output, as the block's counters count it
    function void tally(rp_trig_out o, bit golden);
      if (o.bit_out) triggers++;
      if (o.score > 8'(threshold) && !golden) passed_frames++;
      if (o.flags[FLAG_OVERFLOW]) overflows++;
    endfunction

    function int schedule_latency();
      return sb.leave_offset + TRIGGER_LAT - (FE_WORDS - 1);
    endfunction

    // An accepted frame without a trigger output still takes its decision slot in the model
    function void miss(rp_frame f, longint cycle);
      int latents[LATENTS];
      int score;
      int pass;
      int phase;

      string text = $sformatf("no trigger output for tag %0d (strobe cycle %0d)", f.tag, f.strobe);
      if (!sb.tolerate_until(f, sb.decision_cycle(f) + 1, text, UNITS_DECISION)) sb.check(0, text);
      foreach (latents[n]) latents[n] = int'(f.latent[n]);
      void'(rp_model_trig_decide(latents, int'(f.flags), score, pass, phase));
      rp_model_raw_apply(cycle, 0, 0);
    endfunction

    // READOUT PACKETS
    function void check_packet(rp_packet p, int expected[1+RAW_WORDS]);
      logic [TAG_W-1:0] tag = p.word[0][15:8];
      logic [1:0] trailer = p.word[PACKET_WORDS-1][1:0];
      string where = $sformatf("packet tag %0d ending at cycle %0d", tag, p.cycle);
      int outcome = ECC_NONE;
      int wrong = 0;
      string text = "";
      rp_frame f = null;

      if (queued_tags.size() > 0) begin
        void'(queued_tags.pop_front());
        f = queued_frames.pop_front();
      end
      if (f != null) sb.deferring = 1;
      if (ecc_expect.exists(int'(tag))) begin
        outcome = ecc_expect[int'(tag)];
        ecc_expect.delete(int'(tag));
      end
      packets_seen++;
      if (trailer[0]) packets_corrected++;
      if (trailer[1]) packets_uncorrected++;

      sb.check(p.word[0] == 16'(expected[0]), $sformatf("%s: header %h, expected %h", where, p.word[0],
                                                        16'(expected[0])));
      sb.check(p.word[PACKET_WORDS-1][15:2] == '0, $sformatf("%s: trailer %h", where, p.word[PACKET_WORDS-1]));
      for (int n = 0; n < RAW_WORDS; n++)
        if (p.word[1+n] !== 16'(expected[1+n])) begin
          wrong++;
          if (wrong <= 4) text = {text, $sformatf(" word %0d %h/%h", n, p.word[1+n], 16'(expected[1+n]))};
        end

      case (outcome)
        ECC_SINGLE_MAYBE: sb.check(!trailer[1], $sformatf("%s: trailer %b, expected 0x", where, trailer));
        ECC_DOUBLE_MAYBE: ;
        ECC_DOUBLE: begin
          doubles_read++;
          sb.check(trailer[1], $sformatf("%s: trailer %b after a double store error, expected 1x", where, trailer));
        end
        default: sb.check(trailer == 2'b00, $sformatf("%s: trailer %b, expected 00", where, trailer));
      endcase

      // Data behind an uncorrectable word is not defined
      if (!trailer[1] || (outcome != ECC_DOUBLE_MAYBE && outcome != ECC_DOUBLE))
        sb.check(wrong == 0, $sformatf("%s: %0d raw words differ, seen/expected%s", where, wrong, text));
      else if (wrong > 0) $display("%s: %0d raw words differ after an uncorrectable error", where, wrong);
      if (f != null) settle(f, p.cycle, UNITS_PACKET, p.read_from);
    endfunction

    // Checks that failed while deferred stand unless an upset of UNITS that held the frame explains them
    function void settle(rp_frame f, longint last, int units, longint read_from = -1);
      string failures[$] = sb.deferred;
      sb.deferring = 0;
      sb.deferred.delete();
      if (failures.size() > 0 && !sb.tolerate_until(f, last, failures[0], units, read_from))
        foreach (failures[i]) sb.check(0, failures[i]);
    endfunction

    // A decision is taken once every header near it has been seen
    function void tick(longint cycle, int missing_after);
      int expected[1+RAW_WORDS];

      while (outputs.size() > 0 && cycle > outputs[0].cycle + RAW_SLACK + 1) decide(outputs.pop_front());
      while (outputs.size() == 0 && sb.pending.size() > 0 &&
             cycle > sb.pending[0].strobe + FE_WORDS - 1 + missing_after)
        miss(sb.pending.pop_front(), cycle);

      while (packets.size() > 0) begin
        if (rp_model_raw_packet(expected) != 0) check_packet(packets.pop_front(), expected);
        else if (outputs.size() == 0) begin
          sb.check(0, $sformatf("packet tag %0d ending at cycle %0d with no queued frame", packets[0].word[0][15:8],
                                packets[0].cycle));
          void'(packets.pop_front());
        end else break;
      end
    endfunction

    function bit idle();
      return outputs.size() == 0 && packets.size() == 0 && sb.pending.size() == 0 && rp_model_raw_queued() == 0;
    endfunction

    function void report(string test);
      $display("%s: %0d trigger outputs, %0d with trigger bit 1, %0d passed, %0d overflows", test, outputs_seen, triggers,
               passed_frames, overflows);
      $display("%s: %0d packets, %0d corrected, %0d uncorrectable; trigger latency %0d cycles (min %0d, max %0d)", test,
               packets_seen, packets_corrected, packets_uncorrected, latency, latency_min, latency_max);
    endfunction

  endclass

  rp_trigger_scoreboard tsb;

endpackage

module rp_trigger_monitor
  import rp_pkg::*;
  import rp_trigger_pkg::*;
(
  input logic                    i_clk,
  input longint                  i_cycle,
  input logic                    i_trig_valid,
  input logic                    i_trig_bit,
  input logic [TAG_W-1:0]        i_trig_tag,
  input logic [7:0]              i_trig_score,
  input logic [TRIG_FLAGS_W-1:0] i_trig_flags
);

  bit quiet;
  int quiet_violations;

  // Outputs come from registers, so they are sampled in the middle of the cycle
  always @(negedge i_clk) begin
    if (i_trig_valid === 1'b1) begin
      if (quiet) begin
        quiet_violations++;
        rp_scoreboard_pkg::sb.check(0, $sformatf("trigger output tag %0d at cycle %0d while quiet", i_trig_tag,
                                                 i_cycle));
      end else begin
        automatic rp_trig_out o = new();
        o.cycle = i_cycle;
        o.bit_out = i_trig_bit;
        o.tag = i_trig_tag;
        o.score = i_trig_score;
        o.flags = i_trig_flags;
        tsb.output_seen(o);
      end
    end else if (i_trig_valid !== 1'b0 && !quiet)
      rp_scoreboard_pkg::sb.check(0, $sformatf("o_trig_valid is %b at cycle %0d", i_trig_valid, i_cycle));
  end

endmodule
