module rp_uplink_monitor
  import rp_scoreboard_pkg::*;
(
  input logic        i_clk,
  input longint      i_cycle,
  input logic [31:0] i_up_data,
  input logic        i_up_valid,
  input logic        i_up_first
);

  localparam int PACKET_WORDS = 5;

  logic [31:0] words[PACKET_WORDS];
  int count;
  int packets;
  int cut_packets;
  int cut_words;  // words of the last cut packet
  bit expect_cut;  // a reset is due to cut the packet in progress
  longint last_valid;

  initial begin
    count = 0;
    packets = 0;
    last_valid = -1;
  end

  function automatic void flush();
    if (count != 0) begin
      cut_packets++;
      cut_words = count;
    end
    count = 0;
  endfunction

  // Outputs come from registers, so they are sampled in the middle of the cycle
  always @(negedge i_clk) begin
    if (i_up_valid) last_valid = i_cycle;

    if (i_up_valid && i_up_first) begin
      if (count != 0) sb.framing($sformatf("header at cycle %0d inside a packet of %0d words", i_cycle, count), i_cycle);
      words[0] = i_up_data;
      count = 1;
    end else if (i_up_valid) begin
      if (count == 0) sb.framing($sformatf("uplink word %h at cycle %0d without a header", i_up_data, i_cycle), i_cycle);
      else begin
        words[count] = i_up_data;
        count++;
      end
    end else if (count != 0 && expect_cut) begin
      cut_packets++;
      cut_words = count;
      $display("packet cut after %0d words at cycle %0d", count, i_cycle);
      count = 0;
    end else if (count != 0) begin
      sb.framing($sformatf("packet broken off after %0d words at cycle %0d", count, i_cycle), i_cycle);
      count = 0;
    end

    if (count == PACKET_WORDS) begin
      packets++;
      sb.packet(words, i_cycle);
      count = 0;
    end
  end

endmodule
