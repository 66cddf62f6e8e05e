// Replays recorded top-level inputs into the encoder netlist and checks the uplink packets.
`timescale 1ns / 1ps
module tb_gate;

  localparam int FE_W = 160;
  localparam int TAG_W = 8;
  localparam int PACKET_WORDS = 5;
  localparam int MAX_PACKETS = 4096;
  localparam int TILES = 16;
  localparam int STEPS = 64;

  // CLOCK AND INPUTS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic fe_strobe = 1'b0;
  logic [TAG_W-1:0] fe_tag = '0;
  logic [FE_W-1:0] fe_cells = '0;
  logic scl = 1'b1;
  logic master_sda = 1'b1;
  logic sda_line;

  always #5 clk = ~clk;

  // DUT
  wire [31:0] up_data;
  wire up_valid;
  wire up_first;
  wire sda_oe;
  wire alarm;

  assign sda_line = master_sda & ~sda_oe;

  rp_encoder_top dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_fe_cells (fe_cells),
      .i_fe_strobe(fe_strobe),
      .i_fe_tag   (fe_tag),
      .o_up_data  (up_data),
      .o_up_valid (up_valid),
      .o_up_first (up_first),
      .i_scl      (scl),
      .i_sda      (sda_line),
      .o_sda_oe   (sda_oe),
      .i_i2c_addr (3'd0),
      .o_alarm    (alarm)
  );

  // EXPECTED PACKETS
  logic [31:0] expected[MAX_PACKETS*PACKET_WORDS];
  int expected_words;
  int seen_words;
  int errors;
  int unknown_cycles;
  bit out_of_reset;

  // TILE MEMORIES
  logic [63:0] sched_image[TILES][STEPS];
  logic [63:0] wgt_image[TILES][STEPS];

  `include "macro_paths.svh"

  task automatic read_cfg(input string path);
    int fd;
    int tile;
    int step;
    string line;
    string key;
    logic [63:0] word;
    for (int t = 0; t < TILES; t++)
      for (int s = 0; s < STEPS; s++) begin
        sched_image[t][s] = '0;
        wgt_image[t][s] = '0;
      end
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "FAIL: cannot open %s", path);
    while ($fgets(line, fd) > 0) begin
      if ($sscanf(line, "%s %d %d %h", key, tile, step, word) == 4) begin
        if (key == "sched") sched_image[tile][step] = word;
        else if (key == "wgt") wgt_image[tile][step] = word;
      end
    end
    $fclose(fd);
  endtask

  // UPLINK CHECK
  always @(posedge clk) begin
    if (out_of_reset && (^{up_valid, up_first, sda_oe, alarm} === 1'bx)) begin
      unknown_cycles++;
      if (unknown_cycles <= 5)
        $display("ERROR: control output unknown at %0t: valid %b first %b sda_oe %b alarm %b", $time, up_valid,
                 up_first, sda_oe, alarm);
    end
    if (out_of_reset && alarm === 1'b1) begin
      errors++;
      if (errors <= 10) $display("ERROR: alarm raised at %0t", $time);
    end
    if (up_valid === 1'b1) begin
      if (seen_words >= expected_words) begin
        errors++;
        if (errors <= 10) $display("ERROR: uplink word %h beyond the %0d expected", up_data, expected_words);
      end else if (up_data !== expected[seen_words] || up_first !== (seen_words % PACKET_WORDS == 0)) begin
        errors++;
        if (errors <= 10)
          $display("ERROR: uplink word %0d is %h first %b, expected %h", seen_words, up_data, up_first,
                   expected[seen_words]);
      end
      seen_words++;
    end
  end

  // REPLAY
  initial begin
    string dir;
    string cfg;
    string line;
    int fd;
    int cycles;
    logic [31:0] words[PACKET_WORDS];

    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "FAIL: no +vectors directory");
    if (!$value$plusargs("cfg=%s", cfg)) $fatal(1, "FAIL: no +cfg file");
    read_cfg(cfg);

    fd = $fopen({dir, "/expected.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL: cannot open %s/expected.txt", dir);
    while ($fscanf(fd, "%h %h %h %h %h", words[0], words[1], words[2], words[3], words[4]) == PACKET_WORDS)
      for (int w = 0; w < PACKET_WORDS; w++) expected[expected_words++] = words[w];
    $fclose(fd);
    if (expected_words == 0) $fatal(1, "FAIL: no expected packets");

    fd = $fopen({dir, "/stimulus.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL: cannot open %s/stimulus.txt", dir);
    while ($fgets(line, fd) > 0) begin
      if (line == "load\n") begin
        load_memories();
        continue;
      end
      @(negedge clk);
      if ($sscanf(line, "%b %b %h %h %b %b", rst_n, fe_strobe, fe_tag, fe_cells, scl, master_sda) != 6)
        $fatal(1, "FAIL: bad stimulus line %s", line);
      if (rst_n === 1'b1) out_of_reset = 1'b1;
      cycles++;
      if (cycles % 5000 == 0) $display("gate: %0d cycles", cycles);
    end
    $fclose(fd);
    repeat (4) @(negedge clk);

    $display("gate: %0d cycles replayed, %0d of %0d expected uplink words seen", cycles, seen_words, expected_words);
    if (seen_words != expected_words) errors++;
    if (unknown_cycles > 0) $display("ERROR: control outputs unknown in %0d cycles after reset", unknown_cycles);
    if (errors == 0 && unknown_cycles == 0) $display("PASS: gate");
    else $fatal(1, "FAIL: gate, %0d uplink errors", errors);
    $finish;
  end

endmodule
