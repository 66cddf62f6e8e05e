module rp_readout_monitor
  import rp_trigger_pkg::*;
(
  input  logic        i_clk,
  input  longint      i_cycle,
  input  logic [15:0] i_ro_data,
  input  logic        i_ro_valid,
  input  logic        i_ro_first,
  input  logic        i_ro_last,
  output logic        o_ro_ready
);

  localparam string DATA_REGISTER = "u_raw_pipe.u_readout.data_r";

  int unsigned state;
  int ready_percent;
  bit hold;  // ready low whatever the percentage
  bit quiet;  // no word may be offered
  bit cut_allowed;  // a soft reset may withdraw the word on offer
  int quiet_violations;

  rp_packet packet;
  int count;
  bit stalled;  // a word was offered and not taken in the previous cycle
  logic [15:0] stalled_data;
  logic stalled_first;
  logic stalled_last;
  longint read_from;
  longint row_free = -1;  // the last row of the packet on the port left the store read registers
  longint trailer_taken = -1;
  int transfers;
  int stalls;

  initial begin
    state = 1;
    ready_percent = 100;
    o_ro_ready = 0;
  end

  function automatic int unsigned draw();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic void setup(int unsigned seed, int percent);
    state = seed == 0 ? 32'h0bad_cafe : seed ^ 32'h5a5a_0f0f;
    void'(draw());
    ready_percent = percent;
  endfunction

  function automatic void flush();
    count = 0;
    stalled = 0;
  endfunction

  // Ready is set in the middle of the cycle, for the edge that closes it
  always @(negedge i_clk) begin
    bit ready;
    bit transfer;

    if (quiet && i_ro_valid === 1'b1) begin
      quiet_violations++;
      rp_scoreboard_pkg::sb.check(0, $sformatf("readout word %h at cycle %0d while quiet", i_ro_data, i_cycle));
    end

    if (stalled && !quiet && cut_allowed && i_ro_valid === 1'b0) begin
      $display("readout word %h withdrawn at cycle %0d by the soft reset, %0d words of the packet read", stalled_data,
               i_cycle, count);
      count = 0;
    end else if (stalled && !quiet) begin
      // A held word may change only by an upset of the data register in this or the last cycle
      rp_scoreboard_pkg::sb.check(i_ro_valid === 1'b1 && (i_ro_data === stalled_data ||
                                                         rp_scoreboard_pkg::sb.upset_near(DATA_REGISTER, i_cycle, 1)) &&
                                  i_ro_first === stalled_first &&
                                  i_ro_last === stalled_last,
                                  $sformatf("readout word %h first %b last %b withdrawn or changed to valid %b %h %b %b at cycle %0d",
                                            stalled_data, stalled_first, stalled_last, i_ro_valid, i_ro_data,
                                            i_ro_first, i_ro_last, i_cycle));
    end

    // Header and trailer offered for the first time. The first row of a packet can be read from
    // the store once the row before it is on its way out, which for a packet right behind
    // another is the last row of that one.
    if (!quiet && i_ro_valid === 1'b1 && i_ro_first === 1'b1 && !stalled) begin
      tsb.header_seen(i_cycle);
      read_from = trailer_taken >= i_cycle - READOUT_LEAD ? row_free : i_cycle - READOUT_LEAD;
    end
    if (!quiet && i_ro_valid === 1'b1 && i_ro_last === 1'b1 && !stalled) tsb.trailer_seen(i_cycle);

    ready = !hold && (draw() % 100) < ready_percent;
    o_ro_ready = ready;
    transfer = !quiet && ready && i_ro_valid === 1'b1;

    stalled = !quiet && i_ro_valid === 1'b1 && !ready;
    stalled_data = i_ro_data;
    stalled_first = i_ro_first;
    stalled_last = i_ro_last;
    if (stalled) stalls++;

    if (transfer) begin
      transfers++;
      if (i_ro_first) begin
        rp_scoreboard_pkg::sb.check(count == 0, $sformatf("header at cycle %0d after %0d words of a packet", i_cycle,
                                                          count));
        packet = new();
        packet.read_from = read_from;
        count = 0;
      end else if (count == 0) begin
        rp_scoreboard_pkg::sb.check(0, $sformatf("readout word %h at cycle %0d without a header", i_ro_data, i_cycle));
        packet = new();
      end
      if (count < PACKET_WORDS) packet.word[count] = i_ro_data;
      count++;
      if (count == PACKET_WORDS - 1 - ROW_WORDS) row_free = i_cycle;

      if (i_ro_last) begin
        rp_scoreboard_pkg::sb.check(count == PACKET_WORDS, $sformatf("trailer at cycle %0d as word %0d of a packet",
                                                                     i_cycle, count));
        packet.cycle = i_cycle;
        trailer_taken = i_cycle;
        if (count == PACKET_WORDS) tsb.packet_seen(packet);
        count = 0;
      end else if (count >= PACKET_WORDS) begin
        rp_scoreboard_pkg::sb.check(0, $sformatf("packet without trailer after %0d words at cycle %0d", count, i_cycle));
        count = 0;
      end
    end
  end

endmodule
