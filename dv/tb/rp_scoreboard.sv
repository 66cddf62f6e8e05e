package rp_scoreboard_pkg;

  import rp_pkg::*;

  import "DPI-C" function int rp_model_load(input string path);
  import "DPI-C" function void rp_model_frame(input int cells[CELLS], output int latents[LATENTS]);
  import "DPI-C" function int rp_model_layers();
  import "DPI-C" function int rp_model_relu(input int layer, input int channel);
  import "DPI-C" function int rp_model_signature(input int latents[LATENTS]);
  import "DPI-C" function void rp_model_table_reset();
  import "DPI-C" function void rp_model_table_plant(input int kind, input int word, input int bits);
  import "DPI-C" function int rp_model_table_read(input int kind, input int word);
  import "DPI-C" function int rp_model_table_errors(input int kind, input int word);
  import "DPI-C" function int rp_model_table_corrected();
  import "DPI-C" function int rp_model_table_uncorrected();
  import "DPI-C" function int rp_model_golden_reads();
  import "DPI-C" function longint rp_model_scrub_due(input int n);
  import "DPI-C" function int rp_model_scrub_word(input int n);
  import "DPI-C" function int rp_model_bank_load(input int bank, input string path);
  import "DPI-C" function void rp_model_bank_egress(input int bank, input int periods, input int step);
  import "DPI-C" function int rp_model_swap_reset(input int bank);
  import "DPI-C" function int rp_model_swap_at(input longint frame, input int bank);
  import "DPI-C" function int rp_model_swap_frame(input longint frame, input int cells[CELLS], output int latents[LATENTS]);
  import "DPI-C" function int rp_model_swap_egress_time(input longint frame, input int ii);

  localparam logic [7:0] HEADER_MARK = 8'hA5;
  localparam int FLAG_INVALID = 0;
  localparam int FLAG_ECC = 1;
  localparam int FLAG_TAG_GAP = 2;
  localparam int FLAG_SELFTEST = 3;
  localparam int UPSET_SLACK = 2;  // cycles before a strobe in which a datapath upset may still reach its frame
  localparam int LEAVE_LAT = 1;  // flag read to the frame leaving the core
  localparam int TRIGGER_LAT = 22;  // frame leaving the core to its trigger output
  localparam int UPLINK_WORDS = 5;
  localparam int READ_AHEAD = 2;  // memory read to execution of a step
  localparam int TABLE_GAIN = 0;  // table numbers of the model
  localparam int TABLE_GOLDEN = 1;
  localparam int READ_CORRECTED = 1;
  localparam int READ_UNCORRECTABLE = 2;
  localparam int HEADER_BANK = 4;

  // Units that hold frame data, by the flop names of the elaborated tops
  typedef enum int {
    UNIT_FRONT_END,
    UNIT_ARRAY,
    UNIT_EGRESS,
    UNIT_UPLINK,
    UNIT_SCORER,
    UNIT_DECISION,
    UNIT_RAW,
    UNIT_READOUT,
    UNIT_NONE
  } unit_e;

  // Units that feed each checked output
  localparam int UNITS_UPLINK = 1 << UNIT_FRONT_END | 1 << UNIT_ARRAY | 1 << UNIT_EGRESS | 1 << UNIT_UPLINK;
  localparam int UNITS_DECISION = 1 << UNIT_FRONT_END | 1 << UNIT_ARRAY | 1 << UNIT_EGRESS | 1 << UNIT_SCORER |
                                  1 << UNIT_DECISION | 1 << UNIT_RAW;
  localparam int UNITS_PACKET = 1 << UNIT_FRONT_END | 1 << UNIT_SCORER | 1 << UNIT_DECISION | 1 << UNIT_RAW |
                                1 << UNIT_READOUT;

  class rp_frame;
    int unsigned seq;
    logic [TAG_W-1:0] tag;
    longint strobe;  // cycle 0
    logic [3:0] flags;
    logic [3:0] care;  // flag bits that are compared
    logic [ACT_W-1:0] latent[LATENTS];
    int bank;
    int latency;  // expected, used with banks only
    int timeout;
  endclass

  class rp_scoreboard;

    // SCHEDULE CONSTANTS
    int ii;
    int egress_periods;
    int egress_step;
    int latency_formula;  // last input word to last latent word
    int cap1_offset;  // cycle 0 to the second egress capture
    int read_offset;  // cycle 0 to the flag read
    int leave_offset;  // cycle 0 to the frame leaving the core
    int header_offset;  // cycle 0 to the uplink header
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
    int latency_min;
    int latency_max;

    // PROGRAM BANKS
    // With banks on, every frame takes the bank of the model's swap schedule, and its latency
    // and timeout follow from the egress settings of that bank. Without them, every frame takes
    // frame_bank and the timing of configure.
    int frame_bank;
    bit banked;
    longint swap_base;  // sequence number of the model's frame 0
    bit swap_armed;
    longint swap_from;  // frames from this strobe cycle on take swap_bank
    int swap_bank;
    int bank_latency_min[2];
    int bank_latency_max[2];
    int bank_packets[2];

    // SELF-TEST
    bit golden_armed;
    logic [ACT_W-1:0] golden_latent[LATENTS];
    longint golden_from;  // earliest strobe the golden frame may displace
    longint golden_to;
    int golden_packets;
    int golden_seq;
    bit golden_free;  // the specification gives no latents for the next golden frame
    logic [ACT_W-1:0] golden_seen[LATENTS];  // latents of the last golden packet
    bit golden_seen_valid;

    // DATAPATH UPSETS, each allowed to corrupt one frame whose data it hit
    longint upset_at[$];
    string upset_name[$];
    unit_e upset_unit[$];
    int upset_frame[$];  // sequence number of the frame it corrupted, -1 for none yet, -2 for an output alone
    int corrupted;
    int framing_errors;
    bit deferring;  // failed checks are kept in DEFERRED until the caller has tried an upset
    string deferred[$];

    function new();
      latency = -1;
      latency_min = -1;
      latency_max = -1;
      golden_seq = -1;
      first_after_arm = 1;
    endfunction

    function void configure(int period, int periods, int step);
      ii = period;
      egress_periods = periods;
      egress_step = step;
      cap1_offset = START_LAT + ii * egress_periods + egress_step + 1;
      read_offset = cap1_offset + ALARM_LAT;
      leave_offset = read_offset + LEAVE_LAT;
      header_offset = leave_offset + 1;
      latency_formula = header_offset + UPLINK_WORDS - 1 - (FE_WORDS - 1);
      timeout = latency_formula + 2 * ii;
    endfunction

    // CHECK BOOKKEEPING
    function void check(bit ok, string what);
      if (ok) passed++;
      else if (deferring) deferred.push_back(what);
      else begin
        failed++;
        $display("ERROR: %s", what);
      end
    endfunction

    // Banks on, every frame in BANK until the next expect_swap
    function void start_banks(int bank);
      banked = 1;
      frame_bank = bank;
      swap_base = next_seq;
      swap_armed = 0;
      foreach (bank_packets[b]) begin
        bank_latency_min[b] = -1;
        bank_latency_max[b] = -1;
        bank_packets[b] = 0;
      end
      if (rp_model_swap_reset(bank) != 0) check(0, $sformatf("model refuses a swap schedule from bank %0d", bank));
    endfunction

    function void configure_bank(int bank, int periods, int step);
      rp_model_bank_egress(bank, periods, step);
    endfunction

    // A swap taken in cycle S: the frames of every slot from S on belong to BANK
    function void expect_swap(longint acted, int bank);
      swap_armed = 1;
      swap_from = acted;
      swap_bank = bank;
    endfunction

    function int frame_latency(longint frame);
      return START_LAT + rp_model_swap_egress_time(frame, ii) + 1 + ALARM_LAT + LEAVE_LAT + 1 + UPLINK_WORDS - 1 -
             (FE_WORDS - 1);
    endfunction

    function void arm();
      first_after_arm = 1;
      arm_seq = next_seq;
    endfunction

    // EXPECTED FRAMES
    function rp_frame add_frame(logic [TAG_W-1:0] tag, int cells[CELLS], longint strobe);
      rp_frame f = new();
      int latents[LATENTS];

      f.seq = next_seq++;
      if (banked) begin
        longint frame = longint'(f.seq) - swap_base;
        if (swap_armed && strobe >= swap_from) begin
          if (rp_model_swap_at(frame, swap_bank) != 0) check(0, $sformatf("model refuses a swap at frame %0d", frame));
          frame_bank = swap_bank;
          swap_armed = 0;
        end
        f.bank = rp_model_swap_frame(frame, cells, latents);
        f.latency = frame_latency(frame);
        f.timeout = f.latency + 2 * ii;
      end else begin
        rp_model_frame(cells, latents);
        f.bank = frame_bank;
      end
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
        if (pending[i].strobe + 1 <= t && t <= pending[i].strobe + read_offset) begin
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

    // SELF-TEST
    // The next self-test packet replaces the frame of one strobe in [from, to]
    function void expect_golden(int cells[CELLS], longint from, longint to);
      int latents[LATENTS];
      rp_model_frame(cells, latents);
      foreach (latents[n]) golden_latent[n] = latents[n][ACT_W-1:0];
      golden_armed = 1;
      golden_from = from;
      golden_to = to;
    endfunction

    // DATAPATH UPSET TOLERANCE
    function longint lifetime_end(rp_frame f);
      return f.strobe + leave_offset + UPLINK_WORDS;
    endfunction

    function longint decision_cycle(rp_frame f);
      return f.strobe + leave_offset + TRIGGER_LAT;
    endfunction

    function unit_e unit_of(string name);
      if (has_prefix(name, "u_core.u_fe_port.")) return UNIT_FRONT_END;
      if (has_prefix(name, "u_core.u_edge_")) return UNIT_FRONT_END;
      if (has_prefix(name, "u_core.u_selftest.check_")) return UNIT_EGRESS;
      if (has_prefix(name, "u_core.u_selftest.")) return UNIT_FRONT_END;
      if (has_prefix(name, "u_core.u_array.")) return UNIT_ARRAY;
      if (has_prefix(name, "u_core.u_egress.")) return UNIT_EGRESS;
      if (has_prefix(name, "u_uplink_fmt.")) return UNIT_UPLINK;
      if (has_prefix(name, "u_scorer.")) return UNIT_SCORER;
      if (has_prefix(name, "u_raw_pipe.o_trig_")) return UNIT_DECISION;
      if (has_prefix(name, "u_raw_pipe.u_readout.") || has_prefix(name, "u_raw_pipe.u_store.")) return UNIT_READOUT;
      if (has_prefix(name, "u_raw_pipe.")) return UNIT_RAW;
      return UNIT_NONE;
    endfunction

    function bit has_prefix(string name, string prefix);
      return name.len() >= prefix.len() && name.substr(0, prefix.len() - 1) == prefix;
    endfunction

    function void add_datapath_upset(longint cycle, string name);
      upset_at.push_back(cycle);
      upset_name.push_back(name);
      upset_unit.push_back(unit_of(name));
      upset_frame.push_back(-1);
    endfunction

    // Whether a unit holds data of frame F in cycle AT. Nothing counts after LAST, the cycle of
    // the output being checked, and the readout holds the frame only from READ_FROM on.
    function bit holds_frame(unit_e unit, longint at, rp_frame f, longint last, longint read_from);
      longint t = at - f.strobe;
      longint leave = leave_offset;
      longint decision = leave + TRIGGER_LAT;
      longint arrival = START_LAT + FE_WORDS;  // last input word in the edge registers
      if (at > last) return 0;
      case (unit)
        UNIT_FRONT_END: return t >= -UPSET_SLACK && t <= arrival;
        UNIT_ARRAY: return t >= START_LAT - 1 - READ_AHEAD && t <= read_offset;
        UNIT_EGRESS: return t >= cap1_offset - 2 && t <= leave + 1;
        UNIT_UPLINK: return t >= leave - 1 && t <= leave + UPLINK_WORDS;
        UNIT_SCORER: return t >= leave - 1 && t <= decision;
        UNIT_DECISION: return t >= decision - 1 && t <= decision + 1;
        UNIT_RAW: return (t >= 0 && t <= arrival) || t >= decision - 1;
        UNIT_READOUT: return read_from >= 0 && at >= read_from;
        default: return 0;
      endcase
    endfunction

    // Claims the upset that can explain a corrupted frame, or returns 0 when none can
    function bit tolerate(rp_frame f, string what);
      return tolerate_until(f, lifetime_end(f), what, UNITS_UPLINK);
    endfunction

    // Only upsets of UNITS, the units that feed the corrupted output, are looked at
    function bit tolerate_until(rp_frame f, longint last, string what, int units, longint read_from = -1);
      foreach (upset_at[i])
        if (units[upset_unit[i]] && holds_frame(upset_unit[i], upset_at[i], f, last, read_from)) begin
          if (upset_frame[i] == int'(f.seq)) return 1;
          if (upset_frame[i] == -1) begin
            upset_frame[i] = f.seq;
            corrupted++;
            $display("frame %0d tag %0d (strobe cycle %0d) corrupted by the upset of %s at cycle %0d: %s", f.seq, f.tag,
                     f.strobe, upset_name[i], upset_at[i], what);
            return 1;
          end
        end
      return 0;
    endfunction

    // An output that belongs to no frame, made by an upset of an output register of UNIT
    function bit tolerate_output(unit_e unit, longint cycle, string what);
      foreach (upset_at[i])
        if (upset_unit[i] == unit && upset_frame[i] == -1 && cycle >= upset_at[i] && cycle <= upset_at[i] + 1) begin
          upset_frame[i] = -2;
          $display("output at cycle %0d made by the upset of %s at cycle %0d: %s", cycle, upset_name[i], upset_at[i],
                   what);
          return 1;
        end
      return 0;
    endfunction

    // Whether NAME was upset in cycle AT or up to SPAN cycles before it
    function bit upset_near(string name, longint at, int span);
      foreach (upset_at[i]) if (upset_name[i] == name && at >= upset_at[i] && at <= upset_at[i] + span) return 1;
      return 0;
    endfunction

    // Broken uplink framing is allowed only after an upset of the uplink formatter or the egress
    // that holds the words of a packet
    function void framing(string what, longint cycle);
      foreach (upset_at[i])
        if ((upset_unit[i] == UNIT_UPLINK || upset_unit[i] == UNIT_EGRESS) && cycle >= upset_at[i] &&
            cycle <= upset_at[i] + ALARM_LAT + 2 + UPLINK_WORDS) begin
          framing_errors++;
          $display("uplink framing after the upset of %s at cycle %0d: %s", upset_name[i], upset_at[i], what);
          return;
        end
      check(0, what);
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
      bit golden;
      string text;
      string errors[$];

      packets++;
      if (flags[FLAG_ECC]) ecc_flagged++;

      foreach (pending[i])
        if (pending[i].tag == tag) begin
          index = i;
          break;
        end
      if (index < 0) begin
        text = $sformatf("unexpected packet tag %0d flags %b at cycle %0d", tag, flags, last_cycle - 4);
        if (pending.size() > 0 && tolerate(pending[0], text)) void'(pending.pop_front());
        else check(0, text);
        return;
      end
      f = pending[index];

      // The golden frame takes the place of one front-end frame and keeps its tag
      golden = flags[FLAG_SELFTEST] && golden_armed && f.strobe >= golden_from && f.strobe <= golden_to;
      if (golden) begin
        golden_armed = 0;
        golden_packets++;
        golden_seq = f.seq;
        f.flags[FLAG_SELFTEST] = 1;
        f.latent = golden_latent;
        for (int n = 0; n < LATENTS; n++) golden_seen[n] = words[1+n/4][8*(n%4)+:8];
        golden_seen_valid = 1;
        $display("self-test packet tag %0d in the slot of strobe cycle %0d", tag, f.strobe);
      end

      if (words[0][31:24] != HEADER_MARK) errors.push_back($sformatf("header marker %h", words[0][31:24]));
      if (words[0][15:5] != '0) errors.push_back($sformatf("header reserved bits %h", words[0][15:5]));
      if (words[0][HEADER_BANK] !== f.bank[0])
        errors.push_back($sformatf("header bank bit %b, frame of bank %0d", words[0][HEADER_BANK], f.bank));
      if (index != 0) errors.push_back($sformatf("packet overtakes %0d older frame(s)", index));

      care = f.care;
      expect_flags = f.flags;
      ecc = ecc_expected(f);
      if (ecc < 0) care[FLAG_ECC] = 0;
      else expect_flags[FLAG_ECC] = ecc[0];
      if ((flags & care) != (expect_flags & care))
        errors.push_back($sformatf("flags %b, expected %b (mask %b)", flags, expect_flags, care));

      // Latents of a frame hit by an uncorrectable error are not defined
      if (!(flags[FLAG_ECC] && !expect_flags[FLAG_INVALID]) && !(golden && golden_free)) begin
        latents_ok = latents_match(words, f);
        if (!latents_ok) begin
          text = "";
          for (int n = 0; n < LATENTS; n++)
            text = {text, $sformatf(" %0d:%h/%h", n, words[1+n/4][8*(n%4)+:8], f.latent[n])};
          errors.push_back($sformatf("latents differ from the model, seen/expected:%s", text));
        end
      end

      seen_latency = int'(last_cycle - (f.strobe + FE_WORDS - 1));
      if (latency < 0) latency = seen_latency;
      if (seen_latency != (banked ? f.latency : latency_formula))
        errors.push_back($sformatf("latency %0d cycles, schedule of bank %0d gives %0d", seen_latency, f.bank,
                                   banked ? f.latency : latency_formula));
      if (banked) begin
        if (bank_latency_min[f.bank] < 0 || seen_latency < bank_latency_min[f.bank]) bank_latency_min[f.bank] = seen_latency;
        if (seen_latency > bank_latency_max[f.bank]) bank_latency_max[f.bank] = seen_latency;
        bank_packets[f.bank]++;
      end
      if (latency_min < 0 || seen_latency < latency_min) latency_min = seen_latency;
      if (seen_latency > latency_max) latency_max = seen_latency;

      pending.delete(index);
      text = $sformatf("frame %0d tag %0d (strobe cycle %0d%s)", f.seq, tag, f.strobe,
                       f.seq == arm_seq ? ", first after ARMED" : "");
      if (errors.size() == 0) check(1, text);
      else if (!tolerate(f, errors[0])) foreach (errors[i]) check(0, {text, ": ", errors[i]});
    endfunction

    // Frames whose packet is overdue are missing
    function void tick(longint cycle);
      while (pending.size() > 0 && cycle > pending[0].strobe + FE_WORDS - 1 + (banked ? pending[0].timeout : timeout)) begin
        string text = $sformatf("missing packet for frame %0d tag %0d (strobe cycle %0d)", pending[0].seq,
                                pending[0].tag, pending[0].strobe);
        if (!tolerate(pending[0], text)) check(0, text);
        void'(pending.pop_front());
      end
    endfunction

    function int report(string test);
      foreach (pending[i])
        check(0, $sformatf("no packet for frame %0d tag %0d (strobe cycle %0d) at the end", pending[i].seq,
                           pending[i].tag, pending[i].strobe));
      pending.delete();
      $display("%s: %0d frames accepted, %0d packets (%0d with the ECC flag), latency %0d to %0d cycles", test,
               accepted, packets, ecc_flagged, latency_min, latency_max);
      if (upset_at.size() > 0)
        $display("%s: %0d datapath upsets, %0d frames corrupted, %0d framing errors after them", test, upset_at.size(),
                 corrupted, framing_errors);
      $display("%s: %0d passed, %0d failed", test, passed, failed);
      return failed;
    endfunction

  endclass

  rp_scoreboard sb;

endpackage
