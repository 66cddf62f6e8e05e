`timescale 1ns / 1ps
module tb_gate_trigger;

  import rp_pkg::*;
  import rp_reg_pkg::*;

  localparam int RO_W = 16;
  localparam int FLAGS_W = 5;
  localparam int PACKET_WORDS = 42;
  localparam int MAX_FRAMES = 16;
  localparam int SCORER_BYTES = 2 * LATENTS + 3;
  localparam int GAIN_CODE_W = 153;
  localparam int DECISION_OFFSET = START_LAT + 1 + ALARM_LAT + 1 + 22;  // strobe to trigger output, less the egress time
  localparam int STATUS_TRIES = 8;
  localparam int DRAIN_LIMIT = 4000;  // cycles after the last strobe
  localparam logic [6:0] I2C_DEVICE = {I2C_ADDR_HIGH, 3'd0};

  // CLOCK AND INPUTS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  logic fe_strobe = 1'b0;
  logic [TAG_W-1:0] fe_tag = '0;
  logic [FE_W-1:0] fe_cells = '0;
  logic ro_ready = 1'b0;
  logic [15:0] ready_lfsr = 16'hACE1;
  logic scl;
  logic master_sda;
  logic sda_line;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  wire sda_oe;
  wire alarm;
  wire trig_valid;
  wire trig_bit;
  wire [TAG_W-1:0] trig_tag;
  wire [ACT_W-1:0] trig_score;
  wire [FLAGS_W-1:0] trig_flags;
  wire [RO_W-1:0] ro_data;
  wire ro_valid;
  wire ro_first;
  wire ro_last;

  assign sda_line = master_sda & ~sda_oe;

  rp_trigger_top dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_fe_cells  (fe_cells),
      .i_fe_strobe (fe_strobe),
      .i_fe_tag    (fe_tag),
      .o_trig_valid(trig_valid),
      .o_trig_bit  (trig_bit),
      .o_trig_tag  (trig_tag),
      .o_trig_score(trig_score),
      .o_trig_flags(trig_flags),
      .o_ro_data   (ro_data),
      .o_ro_valid  (ro_valid),
      .i_ro_ready  (ro_ready),
      .o_ro_first  (ro_first),
      .o_ro_last   (ro_last),
      .i_scl       (scl),
      .i_sda       (sda_line),
      .o_sda_oe    (sda_oe),
      .i_i2c_addr  (3'd0),
      .o_alarm     (alarm)
  );

  rp_i2c_master u_i2c (
      .i_clk(clk),
      .i_sda(sda_line),
      .o_scl(scl),
      .o_sda(master_sda)
  );

  // CONFIGURATION IMAGE
  logic [63:0] sched_image[TILES][STEPS];
  logic [63:0] wgt_image[TILES][STEPS];
  logic [GAIN_CODE_W-1:0] gain_image[FE_WORDS];
  logic [7:0] link_pair[IN_LINKS];
  bit links_set;
  int cfg_ii = -1;
  int cfg_egress_periods = -1;
  int cfg_egress_step = -1;

  // VECTORS FROM THE MODEL
  logic [7:0] ctrl_value;
  logic [7:0] scorer_bytes[SCORER_BYTES];
  int frames;
  logic [TAG_W-1:0] frame_tag[MAX_FRAMES];
  logic [FE_W-1:0] frame_word[MAX_FRAMES][FE_WORDS];
  logic [TAG_W-1:0] exp_tag[MAX_FRAMES];
  logic exp_bit[MAX_FRAMES];
  logic [ACT_W-1:0] exp_score[MAX_FRAMES];
  logic [FLAGS_W-1:0] exp_flags[MAX_FRAMES];
  logic [RO_W-1:0] exp_words[MAX_FRAMES*PACKET_WORDS];
  int exp_word_count;

  // RESULTS
  longint strobe_cycle[MAX_FRAMES];
  int decisions;
  int words_taken;
  int errors;
  int unknown_cycles;
  bit out_of_reset;

  `include "macro_paths.svh"

  task error(input string text);
    errors++;
    if (errors <= 20) $display("ERROR: %s", text);
  endtask

  // FILES
  task read_cfg(input string path);
    int fd;
    int a;
    int b;
    int d;
    string line;
    string key;
    string name;
    logic [63:0] word;
    logic [GAIN_CODE_W-1:0] code;

    for (int t = 0; t < TILES; t++)
      for (int s = 0; s < STEPS; s++) begin
        sched_image[t][s] = '0;
        wgt_image[t][s] = '0;
      end
    for (int k = 0; k < FE_WORDS; k++) gain_image[k] = '0;
    for (int l = 0; l < IN_LINKS; l++) link_pair[l] = 8'(l % PAIRS);
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "FAIL: cannot open %s", path);
    while ($fgets(line, fd) > 0) begin
      key = "";
      if ($sscanf(line, "%s", key) != 1 || key.substr(0, 0) == "#") continue;
      if (key == "reg") begin
        if ($sscanf(line, "reg %s %d", name, a) != 2) $fatal(1, "FAIL: bad line in %s: %s", path, line);
        if (name == "ii") cfg_ii = a;
        else if (name == "egress_periods") cfg_egress_periods = a;
        else if (name == "egress_step") cfg_egress_step = a;
        else $fatal(1, "FAIL: unknown register %s in %s", name, path);
      end else if (key == "link") begin
        if ($sscanf(line, "link %d %d %d", a, b, d) != 3 || a < 0 || a >= IN_LINKS || d != 0)
          $fatal(1, "FAIL: bad line in %s: %s", path, line);
        link_pair[a] = 8'(b);
        links_set = 1'b1;
      end else if (key == "gain") begin
        if ($sscanf(line, "gain %d %h", a, code) != 2 || a < 0 || a >= FE_WORDS)
          $fatal(1, "FAIL: bad line in %s: %s", path, line);
        gain_image[a] = code;
      end else if (key == "sched" || key == "wgt") begin
        if ($sscanf(line, "%s %d %d %h", name, a, b, word) != 4 || a < 0 || a >= TILES || b < 0 || b >= STEPS)
          $fatal(1, "FAIL: bad line in %s: %s", path, line);
        if (key == "sched") sched_image[a][b] = word;
        else wgt_image[a][b] = word;
      end else $fatal(1, "FAIL: unknown key %s in %s", key, path);
    end
    $fclose(fd);
    if (cfg_ii < 0 || cfg_egress_periods < 0 || cfg_egress_step < 0)
      $fatal(1, "FAIL: %s lacks ii, egress_periods or egress_step", path);
  endtask

  task read_vectors(input string dir);
    int fd;
    int count;
    int value;
    string line;
    string key;
    logic [TAG_W-1:0] tag;
    logic [FE_W-1:0] words[FE_WORDS];
    int bit_value;
    logic [ACT_W-1:0] score;
    logic [FLAGS_W-1:0] flags;

    fd = $fopen({dir, "/registers.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL: cannot open %s/registers.txt", dir);
    count = 0;
    ctrl_value = 'x;
    while ($fgets(line, fd) > 0) begin
      if ($sscanf(line, "%s %h", key, value) != 2) $fatal(1, "FAIL: bad line in registers.txt: %s", line);
      if (key == "ctrl") ctrl_value = 8'(value);
      else if (key == "scorer" && count < SCORER_BYTES) scorer_bytes[count++] = 8'(value);
      else $fatal(1, "FAIL: bad line %s in registers.txt", key);
    end
    $fclose(fd);
    if (count != SCORER_BYTES || $isunknown(ctrl_value)) $fatal(1, "FAIL: registers.txt incomplete");

    fd = $fopen({dir, "/frames.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL: cannot open %s/frames.txt", dir);
    while ($fscanf(fd, "%h %h %h %h %h", tag, words[0], words[1], words[2], words[3]) == 1 + FE_WORDS) begin
      if (frames >= MAX_FRAMES) $fatal(1, "FAIL: more than %0d frames", MAX_FRAMES);
      frame_tag[frames] = tag;
      for (int k = 0; k < FE_WORDS; k++) frame_word[frames][k] = words[k];
      frames++;
    end
    $fclose(fd);
    if (frames == 0) $fatal(1, "FAIL: no frames in %s/frames.txt", dir);

    fd = $fopen({dir, "/expected.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL: cannot open %s/expected.txt", dir);
    count = 0;
    while ($fscanf(fd, "%s", key) == 1) begin
      if (key == "trig") begin
        if ($fscanf(fd, "%h %d %h %h", tag, bit_value, score, flags) != 4 || count >= MAX_FRAMES)
          $fatal(1, "FAIL: bad trig line in expected.txt");
        exp_tag[count] = tag;
        exp_bit[count] = bit_value[0];
        exp_score[count] = score;
        exp_flags[count] = flags;
        count++;
      end else if (key == "packet") begin
        for (int w = 0; w < PACKET_WORDS; w++) begin
          if ($fscanf(fd, "%h", value) != 1) $fatal(1, "FAIL: short packet line in expected.txt");
          exp_words[exp_word_count++] = RO_W'(value);
        end
      end else $fatal(1, "FAIL: unknown key %s in expected.txt", key);
    end
    $fclose(fd);
    if (count != frames) $fatal(1, "FAIL: %0d expected decisions for %0d frames", count, frames);
  endtask

  // HOST ACCESS OVER I2C
  task host_write(input reg_addr_t addr, input int count, input string what);
    u_i2c.write_regs(I2C_DEVICE, addr, count);
    if (!(u_i2c.last_ack && u_i2c.data_ok)) error($sformatf("I2C write of %s at %h not acknowledged", what, addr));
  endtask

  // The read is built from the byte tasks of the BFM, because its read_regs returns bytes
  // through an output argument indexed by an automatic variable. Icarus 13 writes such an
  // argument to the wrong element after a delay, and the netlist run crashed in it.
  task host_read_byte(input reg_addr_t addr, output logic [7:0] value, output bit ack);
    bit byte_ack;
    byte unsigned data;
    data = 8'hxx;
    u_i2c.start();
    u_i2c.write_byte({I2C_DEVICE, 1'b0}, byte_ack);
    ack = byte_ack;
    if (byte_ack) begin
      u_i2c.write_byte(addr[15:8], byte_ack);
      u_i2c.write_byte(addr[7:0], byte_ack);
      u_i2c.start();
      u_i2c.write_byte({I2C_DEVICE, 1'b1}, byte_ack);
      ack = byte_ack;
      if (byte_ack) u_i2c.read_byte(1'b0, data);
    end
    u_i2c.stop();
    value = data;
  endtask

  // The target refuses its address until INIT has ended, so a refused read is tried again.
  task wait_state(input seq_state_e target, input string what);
    logic [7:0] status;
    bit ack;
    for (int tries = 0; tries < STATUS_TRIES; tries++) begin
      host_read_byte(ADDR_STATUS, status, ack);
      if (ack && status[STATUS_STATE_LSB+:STATUS_STATE_W] == target) return;
    end
    $fatal(1, "FAIL: %s, STATUS %h after %0d reads", what, status, STATUS_TRIES);
  endtask

  task write_gain(input int word);
    logic [7:0] status;
    bit ack;
    for (int k = 0; k < (GAIN_WORD_W + 7) / 8; k++) u_i2c.data_buf[k] = gain_image[word][8*k+:8];
    host_write(ADDR_MEM_DATA_FIRST, (GAIN_WORD_W + 7) / 8, "gain staging bytes");
    u_i2c.data_buf[0] = {MEM_KIND_GAIN, 4'd0};
    u_i2c.data_buf[1] = 8'(word);
    u_i2c.data_buf[2] = 8'(1 << MEM_CMD_WRITE);
    host_write(ADDR_MEM_TARGET, 3, "gain command");
    host_read_byte(ADDR_MEM_STATUS, status, ack);
    if (!ack || !status[MEM_STATUS_DONE] || status[MEM_STATUS_REFUSED] || status[MEM_STATUS_BUSY])
      error($sformatf("gain word %0d: MEM_STATUS %b", word, status));
  endtask

  // OUTPUT CHECKS
  // Outputs come from registers, so they are sampled at the falling edge. The readout is
  // ready in about three cycles of four, from a fixed LFSR, and a word counts as taken when
  // the ready driven here meets a valid word at the next rising edge.
  always @(negedge clk) begin : check
    longint due;

    ready_lfsr = {ready_lfsr[14:0], ready_lfsr[15] ^ ready_lfsr[13] ^ ready_lfsr[12] ^ ready_lfsr[10]};
    ro_ready = ready_lfsr[1:0] != 2'b00;

    if (out_of_reset && ^{trig_valid, ro_valid, ro_first, ro_last, sda_oe, alarm} === 1'bx) begin
      unknown_cycles++;
      if (unknown_cycles <= 5)
        $display("ERROR: control output unknown at cycle %0d: trig_valid %b ro_valid %b first %b last %b sda_oe %b alarm %b",
                 cycle, trig_valid, ro_valid, ro_first, ro_last, sda_oe, alarm);
    end
    if (out_of_reset && alarm === 1'b1) error($sformatf("alarm raised at cycle %0d", cycle));

    if (trig_valid === 1'b1) begin
      if (decisions >= frames)
        error($sformatf("trigger output tag %h at cycle %0d beyond the %0d expected", trig_tag, cycle, frames));
      else begin
        due = strobe_cycle[decisions] + cfg_ii * cfg_egress_periods + cfg_egress_step + DECISION_OFFSET;
        if (trig_tag !== exp_tag[decisions] || trig_bit !== exp_bit[decisions] || trig_score !== exp_score[decisions] ||
            trig_flags !== exp_flags[decisions])
          error($sformatf("decision %0d: tag %h bit %b score %h flags %b, expected %h %b %h %b", decisions, trig_tag,
                          trig_bit, trig_score, trig_flags, exp_tag[decisions], exp_bit[decisions],
                          exp_score[decisions], exp_flags[decisions]));
        if (cycle != due) error($sformatf("decision %0d at cycle %0d, due at %0d", decisions, cycle, due));
      end
      decisions++;
    end

    if (ro_valid === 1'b1 && ro_ready) begin
      if (words_taken >= exp_word_count)
        error($sformatf("readout word %h at cycle %0d beyond the %0d expected", ro_data, cycle, exp_word_count));
      else if (ro_data !== exp_words[words_taken] || ro_first !== (words_taken % PACKET_WORDS == 0) ||
               ro_last !== (words_taken % PACKET_WORDS == PACKET_WORDS - 1))
        error($sformatf("readout word %0d is %h first %b last %b, expected %h", words_taken, ro_data, ro_first,
                        ro_last, exp_words[words_taken]));
      words_taken++;
    end
  end

  // TEST
  initial begin
    string dir;
    string cfg;
    longint first_strobe;
    longint limit;

    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "FAIL: no +vectors directory");
    if (!$value$plusargs("cfg=%s", cfg)) $fatal(1, "FAIL: no +cfg file");
    read_cfg(cfg);
    read_vectors(dir);
    u_i2c.fast_bus();
    u_i2c.negedge_drive = 1'b1;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    out_of_reset = 1'b1;

    wait_state(SEQ_CONFIG, "end of INIT");
    @(negedge clk);
    load_memories();
    $display("gate: tile memories loaded at cycle %0d", cycle);

    u_i2c.data_buf[0] = 8'(cfg_ii);
    u_i2c.data_buf[1] = 8'(cfg_egress_periods);
    u_i2c.data_buf[2] = 8'(cfg_egress_step);
    host_write(ADDR_II, 3, "datapath registers");
    if (links_set) begin
      for (int l = 0; l < IN_LINKS; l++) u_i2c.data_buf[l] = link_pair[l];
      host_write(ADDR_LINK_CFG_FIRST, IN_LINKS, "LINK_CFG");
    end
    for (int k = 0; k < FE_WORDS; k++) write_gain(k);
    for (int i = 0; i < SCORER_BYTES; i++) u_i2c.data_buf[i] = scorer_bytes[i];
    host_write(ADDR_SCORE_MEAN_FIRST, SCORER_BYTES, "scorer registers");
    u_i2c.data_buf[0] = ctrl_value | 8'(1 << CTRL_RUN);
    host_write(ADDR_CTRL, 1, "CTRL");
    wait_state(SEQ_ARMED, "arm over I2C");
    $display("gate: configured and armed at cycle %0d", cycle);

    // FRAMES
    first_strobe = cycle + 4;
    while (cycle < first_strobe) @(negedge clk);
    for (int f = 0; f < frames; f++) begin
      while (cycle < first_strobe + longint'(f) * cfg_ii) @(negedge clk);
      strobe_cycle[f] = cycle;
      for (int k = 0; k < FE_WORDS; k++) begin
        fe_strobe = k == 0;
        fe_tag = k == 0 ? frame_tag[f] : '0;
        fe_cells = frame_word[f][k];
        @(negedge clk);
      end
      fe_strobe = 1'b0;
      fe_cells = '0;
    end

    limit = cycle + DRAIN_LIMIT;
    while ((decisions < frames || words_taken < exp_word_count) && cycle < limit) @(negedge clk);
    repeat (PACKET_WORDS) @(negedge clk);

    $display("gate: %0d cycles, %0d of %0d decisions and %0d of %0d readout words seen", cycle, decisions, frames,
             words_taken, exp_word_count);
    if (decisions != frames || words_taken != exp_word_count) error("time-out or count mismatch at the end of the test");
    if (unknown_cycles > 0) $display("ERROR: control outputs unknown in %0d cycles after reset", unknown_cycles);
    if (errors == 0 && unknown_cycles == 0) $display("PASS: gate_trigger");
    else $fatal(1, "FAIL: gate_trigger, %0d errors", errors);
    $finish;
  end

endmodule
