// Unit testbench of the I2C target and the register file through an I2C master model.
module tb_i2c;
  import rp_pkg::*;
  import rp_reg_pkg::*;

  // verilator lint_off WIDTHEXPAND
  // Every checked field is compared as a 32-bit number.

  localparam logic [2:0] STRAP = 3'b101;
  localparam logic [6:0] DEVICE = {4'b1010, STRAP};
  localparam reg_data_t VARIANT = 8'd1;
  localparam int TILE_LAT = 4;  // tile answer latency of the memory model
  localparam int SEED = 32'h12c0_0042;
  localparam int MAX_ERRORS = 20;
  localparam int QUIET_CYCLES = 8;

  // The unit build has no timescale. One clock period of CLK_PERIOD time units stands for
  // 1/96 MHz, so 50 ns is 4.8 periods.
  localparam int CLK_PERIOD = 10;
  localparam int PULSE_50NS = 50 * 96 * CLK_PERIOD / 1000;

  logic clk;
  logic rst_n = 1'b0;

  initial clk = 1'b0;
  always #(CLK_PERIOD / 2) clk = ~clk;

  // I2C BUS
  // Both masters and the target share open-drain lines. A pulse that pulls a line high models
  // a pull-down that lets go for a moment, so it shows only where no other device holds the
  // line low. The fast-mode master samples the line without the pulse.
  logic scl;
  logic master_scl;
  logic master_sda;
  logic fm_scl = 1'b1;
  logic fm_sda = 1'b1;
  logic scl_pull = 1'b0;
  logic scl_release = 1'b0;
  logic sda_pull = 1'b0;
  logic sda_release = 1'b0;
  logic sda_oe;
  logic sda_quiet;
  logic sda_line;

  assign scl = master_scl & (fm_scl | scl_release) & ~scl_pull;
  assign sda_quiet = master_sda & fm_sda & ~sda_oe;
  assign sda_line = master_sda & (fm_sda | sda_release) & ~sda_oe & ~sda_pull;

  rp_i2c_master u_master (
      .i_clk(clk),
      .i_sda(sda_line),
      .o_scl(master_scl),
      .o_sda(master_sda)
  );

  // SEQUENCER STIMULUS
  seq_state_e state = SEQ_INIT;
  logic init_done = 1'b0;

  // DUT
  logic bus_wr;
  logic bus_rd;
  reg_addr_t bus_addr;
  reg_data_t bus_wdata;
  reg_data_t bus_rdata;
  logic ready;
  logic i2c_mismatch;
  logic reg_wr;
  reg_addr_t reg_addr;
  reg_data_t reg_wdata;
  reg_data_t cfg_rdata;
  logic cfg_rhit;
  logic cfg_refused;
  cfg_t cfg;
  bank_cfg_t [1:0] bank_cfg;
  link_cfg_t [1:0][IN_LINKS-1:0] link_cfg;
  logic [1:0] cfg_bank_wr;
  logic active_bank;
  logic swap_refused;
  reg_data_t swap_rdata;
  logic swap_rhit;
  logic swap_req;
  logic swap_fault_clr;
  logic [1:0] mem_bank_wr;
  logic mem_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  mem_addr_t swap_base;
  logic swap_fits;
  logic swap_busy;
  logic swap_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cfg_mismatch;
  reg_data_t mon_rdata;
  logic mon_rhit;
  logic alarm;
  logic refused_sticky;
  logic mon_mismatch;
  logic alarm_clr;
  logic refused_clr;
  logic stuck_sticky;
  logic stuck_set;
  logic stuck_clr;
  mem_cmd_t [2:0] mem_cmd;
  logic [MEM_W-1:0] mem_wdata;
  logic mem_done;
  logic mem_refused;
  logic [MEM_W-1:0] mem_rdata;
  logic mem_ce;
  logic mem_ue;
  logic gain_we;
  logic [1:0] gain_idx;
  logic [GAIN_WORD_W-1:0] gain_wdata;
  logic regfile_mismatch;
  logic reg_rd;
  logic soft_reset;
  logic selftest_cmd;
  logic selftest_refused_set;
  logic selftest_refused_clr;
  logic selftest_refused_sticky;
  logic gain_rd;
  logic gain_rdone;
  logic [GAIN_WORD_W-1:0] gain_rdata;
  logic golden_we;
  logic golden_rd;
  logic [1:0] golden_idx;
  logic [FE_W-1:0] golden_wdata;
  logic golden_rdone;
  logic [FE_W-1:0] golden_rdata;
  logic [1:0][SIGNATURE_W-1:0] signature;
  logic missing_event;
  reg_data_t var_rdata;
  logic var_rhit;
  reg_data_t st_rdata;
  logic st_rhit;

  rp_i2c_target u_i2c (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_scl         (scl),
      .i_sda         (sda_line),
      .i_addr_strap  (STRAP),
      .i_ready       (ready),
      .o_sda_oe      (sda_oe),
      .o_bus_wr      (bus_wr),
      .o_bus_rd      (bus_rd),
      .o_bus_addr    (bus_addr),
      .o_bus_wdata   (bus_wdata),
      .i_bus_rdata   (bus_rdata),
      .o_tmr_mismatch(i2c_mismatch)
  );

  rp_regfile #(
      .VARIANT(VARIANT)
  ) u_regfile (
      .i_clk                    (clk),
      .i_rst_n                  (rst_n),
      .i_bus_wr                 (bus_wr),
      .i_bus_rd                 (bus_rd),
      .i_bus_addr               (bus_addr),
      .i_bus_wdata              (bus_wdata),
      .o_bus_rdata              (bus_rdata),
      .o_ready                  (ready),
      .i_state                  (state),
      .i_init_done              (init_done),
      .i_mem_allow              (state == SEQ_CONFIG),
      .i_shadow_allow           (1'b0),
      .i_active_bank            (active_bank),
      .o_reg_wr                 (reg_wr),
      .o_reg_rd                 (reg_rd),
      .o_reg_addr               (reg_addr),
      .o_reg_wdata              (reg_wdata),
      .i_cfg_rdata              (cfg_rdata),
      .i_cfg_rhit               (cfg_rhit),
      .i_mon_rdata              (mon_rdata),
      .i_mon_rhit               (mon_rhit),
      .i_selftest_rdata         (st_rdata),
      .i_selftest_rhit          (st_rhit),
      .i_swap_rdata             (swap_rdata),
      .i_swap_rhit              (swap_rhit),
      .i_var_rdata              (var_rdata),
      .i_var_rhit               (var_rhit),
      .i_alarm                  (alarm),
      .i_refused_sticky         (refused_sticky),
      .i_stuck_sticky           (stuck_sticky),
      .i_selftest_refused_sticky(selftest_refused_sticky),
      .o_alarm_clr              (alarm_clr),
      .o_refused_clr            (refused_clr),
      .o_stuck_clr              (stuck_clr),
      .o_selftest_refused_clr   (selftest_refused_clr),
      .o_soft_reset             (soft_reset),
      .o_selftest_cmd           (selftest_cmd),
      .o_swap_req               (swap_req),
      .o_swap_fault_clr         (swap_fault_clr),
      .o_mem_bank_wr            (mem_bank_wr),
      .o_mem_busy               (mem_busy),
      .o_mem_cmd                (mem_cmd),
      .o_mem_wdata              (mem_wdata),
      .i_mem_done               (mem_done),
      .i_mem_refused            (mem_refused),
      .i_mem_rdata              (mem_rdata),
      .i_mem_ce                 (mem_ce),
      .i_mem_ue                 (mem_ue),
      .o_gain_we                (gain_we),
      .o_gain_rd                (gain_rd),
      .o_gain_idx               (gain_idx),
      .o_gain_wdata             (gain_wdata),
      .i_gain_rdone             (gain_rdone),
      .i_gain_rdata             (gain_rdata),
      .i_gain_ce                (1'b0),
      .i_gain_ue                (1'b0),
      .o_golden_we              (golden_we),
      .o_golden_rd              (golden_rd),
      .o_golden_idx             (golden_idx),
      .o_golden_wdata           (golden_wdata),
      .i_golden_rdone           (golden_rdone),
      .i_golden_rdata           (golden_rdata),
      .i_golden_ce              (1'b0),
      .i_golden_ue              (golden_rdone & inject_ue),
      .o_tmr_mismatch           (regfile_mismatch)
  );

  rp_cfg_store u_cfg (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_wr          (reg_wr),
      .i_addr        (reg_addr),
      .i_wdata       (reg_wdata),
      .i_state       (state),
      .i_active_bank (active_bank),
      .i_swap_busy   (swap_busy),
      .o_rdata       (cfg_rdata),
      .o_rhit        (cfg_rhit),
      .o_refused     (cfg_refused),
      .o_cfg         (cfg),
      .o_bank_cfg    (bank_cfg),
      .o_link_cfg    (link_cfg),
      .o_signature   (signature),
      .o_bank_wr     (cfg_bank_wr),
      .o_tmr_mismatch(cfg_mismatch)
  );

  // BANK is answered by the swap control, which sees no period or scrub events here.
  rp_swap_ctrl u_swap (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_soft_reset   (soft_reset),
      .i_cfg          (cfg),
      .i_bank_cfg     (bank_cfg),
      .i_state        (state),
      .i_period_start (1'b0),
      .i_start        (1'b0),
      .i_tiles_stop   (1'b0),
      .i_scrub_advance(1'b0),
      .i_scrub_ue     (1'b0),
      .i_scrub_ue_addr('0),
      .i_scrub_ue_mem (1'b0),
      .i_scrub_ue_tile('0),
      .i_wr           (reg_wr),
      .i_addr         (reg_addr),
      .i_wdata        (reg_wdata),
      .i_swap_req     (swap_req),
      .i_fault_clr    (swap_fault_clr),
      .i_bank_wr      (cfg_bank_wr | mem_bank_wr),
      .i_mem_busy     (mem_busy),
      .o_bank         (active_bank),
      .o_base         (swap_base),
      .o_bank_fits    (swap_fits),
      .o_busy         (swap_busy),
      .o_refused      (swap_refused),
      .o_rdata        (swap_rdata),
      .o_rhit         (swap_rhit),
      .o_tmr_mismatch (swap_mismatch)
  );

  rp_upset_mon u_mon (
      .i_clk                    (clk),
      .i_rst_n                  (rst_n),
      .i_soft_reset             (soft_reset),
      .i_missing                (missing_event),
      .i_dropped                (1'b0),
      .i_tag_error              (1'b0),
      .i_displaced              (1'b0),
      .i_selftest_pass          (1'b0),
      .i_selftest_fail          (1'b0),
      .i_lockstep_err           (1'b0),
      .i_control_upset          (i2c_mismatch | regfile_mismatch),
      .i_config_upset           (cfg_mismatch),
      .i_ecc_corrected          (1'b0),
      .i_ecc_uncorrected        (1'b0),
      .i_alarm_set              (1'b0),
      .i_alarm_clr              (alarm_clr),
      .i_refused_set            (cfg_refused | swap_refused),
      .i_refused_clr            (refused_clr),
      .i_stuck_set              (stuck_set),
      .i_stuck_clr              (stuck_clr),
      .i_selftest_refused_set   (selftest_refused_set),
      .i_selftest_refused_clr   (selftest_refused_clr),
      .i_rd                     (reg_rd),
      .i_addr                   (reg_addr),
      .o_rdata                  (mon_rdata),
      .o_rhit                   (mon_rhit),
      .o_alarm                  (alarm),
      .o_refused_sticky         (refused_sticky),
      .o_stuck_sticky           (stuck_sticky),
      .o_selftest_refused_sticky(selftest_refused_sticky),
      .o_tmr_mismatch           (mon_mismatch)
  );

  int errors = 0;
  int checks = 0;

  task automatic fail(input string what);
    errors++;
    $display("FAIL %0t %s", $time, what);
    if (errors >= MAX_ERRORS) $fatal(1, "tb_i2c stopped after %0d failures", errors);
  endtask

  task automatic check_eq(input string what, input longint unsigned got,
                          input longint unsigned exp);
    checks++;
    if (got !== exp) fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, exp));
  endtask

  // Golden words are compared at full width here only, because a 160-bit compare and format
  // inlined at every check_eq call made the bench's build take many minutes.
  task automatic check_word(input string what, input logic [FE_W-1:0] got,
                            input logic [FE_W-1:0] exp);
    checks++;
    if (got !== exp) fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, exp));
  endtask

  // REFERENCE ENCODER
  // Extended Hamming code of the interface specification, written from its text.
  function automatic logic [MEM_W-1:0] ref_codeword(input logic [56:0] data, input int data_w);
    int r;
    int pos;
    logic [7:0] check;
    logic overall;
    int positions[57];
    logic [MEM_W-1:0] code;
    r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    pos = 3;
    for (int i = 0; i < data_w; i++) begin
      while ((pos & (pos - 1)) == 0) pos++;
      positions[i] = pos;
      pos++;
    end
    check = '0;
    for (int j = 0; j < r; j++) begin
      for (int i = 0; i < data_w; i++) if (((positions[i] >> j) & 1) != 0) check[j] ^= data[i];
    end
    overall = 0;
    for (int i = 0; i < data_w; i++) overall ^= data[i];
    for (int j = 0; j < r; j++) overall ^= check[j];
    check[r] = overall;
    code = '0;
    for (int i = 0; i < data_w; i++) code[i] = data[i];
    for (int j = 0; j <= r; j++) code[data_w+j] = check[j];
    return code;
  endfunction

  // TILE MEMORY MODEL
  // A command is answered TILE_LAT cycles after it, by done or refused, or never by a silent
  // tile. The read data is valid in the done cycle of a read only, and every other cycle
  // carries noise, so a register file that takes the read data at any other time fails. The
  // noise changes in every cycle for NOISE_CYCLES after a command, which outlasts the time-out,
  // and holds between commands, because a new value in every cycle slows the run by a tenth.
  localparam int NOISE_CYCLES = 256;
  logic [MEM_W-1:0] tile_mem[TILES][2][MEM_DEPTH];
  bit tile_refuse = 1'b0;
  bit tile_silent = 1'b0;
  bit inject_ce = 1'b0;
  int commands_seen;
  logic [TILE_LAT-1:0] resp_valid;
  logic [TILE_LAT-1:0] resp_refused;
  logic [TILE_LAT-1:0] resp_read;
  logic [TILE_LAT-1:0][MEM_W-1:0] resp_data;
  logic [MEM_W-1:0] mem_noise;  // xorshift, apart from the tests' random stream and table_noise
  int noise_left;

  // QUIET AFTER RESET
  // No strobe may leave the target or the register file in reset or in the cycles after it,
  // before any I2C transfer could have started.
  int cycles_since_reset;

  always @(posedge clk) begin
    cycles_since_reset <= rst_n ? cycles_since_reset + 1 : 0;
    if (cycles_since_reset < QUIET_CYCLES &&
        (bus_wr || bus_rd || gain_we || gain_rd || golden_we || golden_rd || soft_reset ||
         selftest_cmd || mem_cmd[0].req || mem_cmd[1].req || mem_cmd[2].req))
      fail("strobe during or right after reset");
  end

  // verilator lint_off BLKSEQ
  // The models update their event counts at once for the test thread.
  always @(posedge clk) begin
    logic [MEM_W-1:0] word;
    logic [MEM_W-1:0] noise;
    if (!rst_n) commands_seen = 0;
    resp_valid <= {resp_valid[TILE_LAT-2:0], 1'b0};
    resp_refused <= {resp_refused[TILE_LAT-2:0], 1'b0};
    resp_read <= {resp_read[TILE_LAT-2:0], 1'b0};
    resp_data <= {resp_data[TILE_LAT-2:0], MEM_W'(0)};
    if (!rst_n) begin
      mem_noise  <= 64'h9e37_79b9_7f4a_7c15;
      noise_left <= 0;
    end else if (noise_left > 0) begin
      noise = mem_noise ^ (mem_noise << 13);
      noise ^= noise >> 7;
      mem_noise  <= noise ^ (noise << 17);
      noise_left <= noise_left - 1;
    end
    if (rst_n && (mem_cmd[0].req || mem_cmd[1].req || mem_cmd[2].req)) begin
      noise_left <= NOISE_CYCLES;
      commands_seen++;
      if (mem_cmd[0] != mem_cmd[1] || mem_cmd[1] != mem_cmd[2])
        fail("memory command copies differ");
      resp_valid[0]   <= !tile_silent;
      resp_refused[0] <= tile_refuse;
      resp_read[0]    <= !mem_cmd[0].we;
      if (!tile_refuse && !tile_silent) begin
        if (mem_cmd[0].we) begin
          tile_mem[mem_cmd[0].tile][mem_cmd[0].mem][mem_cmd[0].addr] <= mem_wdata;
        end else begin
          word = tile_mem[mem_cmd[0].tile][mem_cmd[0].mem][mem_cmd[0].addr];
          resp_data[0] <= word & (mem_cmd[0].mem ? MEM_W'({53{1'b1}}) : MEM_W'({57{1'b1}}));
        end
      end
    end
  end

  assign mem_done    = resp_valid[TILE_LAT-1] & ~resp_refused[TILE_LAT-1];
  assign mem_refused = resp_valid[TILE_LAT-1] & resp_refused[TILE_LAT-1];
  assign mem_rdata   = mem_done & resp_read[TILE_LAT-1] ? resp_data[TILE_LAT-1] : mem_noise;
  assign mem_ce      = mem_done & inject_ce;
  assign mem_ue      = 1'b0;

  // GAIN TABLE AND GOLDEN FRAME MODELS
  // A read answers TABLE_LAT cycles after the strobe, as the gain word register of the front
  // end and the read register of the self-test do. The read word is valid in the answer cycle
  // only, and other cycles carry noise, so a register file that takes it early or late fails.
  localparam int TABLE_LAT = 2;
  logic [GAIN_WORD_W-1:0] gain_table[FE_WORDS];
  logic [FE_W-1:0] golden_table[FE_WORDS];
  logic [TABLE_LAT-1:0] gain_rd_pipe;
  logic [TABLE_LAT-1:0] golden_rd_pipe;
  logic [TABLE_LAT-1:0][1:0] gain_idx_pipe;
  logic [TABLE_LAT-1:0][1:0] golden_idx_pipe;
  logic [31:0] table_noise;  // xorshift, apart from the tests' random stream
  int gain_writes;
  int golden_writes;
  int table_reads;
  bit inject_ue = 1'b0;

  function automatic logic [31:0] next_noise(input logic [31:0] x);
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      gain_writes   = 0;
      golden_writes = 0;
      table_reads   = 0;
    end
    gain_rd_pipe    <= rst_n ? {gain_rd_pipe[TABLE_LAT-2:0], gain_rd} : '0;
    golden_rd_pipe  <= rst_n ? {golden_rd_pipe[TABLE_LAT-2:0], golden_rd} : '0;
    gain_idx_pipe   <= {gain_idx_pipe[TABLE_LAT-2:0], gain_idx};
    golden_idx_pipe <= {golden_idx_pipe[TABLE_LAT-2:0], golden_idx};
    table_noise     <= rst_n ? next_noise(table_noise) : 32'h2c0f_5a17;
    if (rst_n && gain_we) begin
      gain_table[gain_idx] <= gain_wdata;
      gain_writes++;
    end
    if (rst_n && golden_we) begin
      golden_table[golden_idx] <= golden_wdata;
      golden_writes++;
    end
    if (rst_n && (gain_rd || golden_rd)) table_reads++;
  end

  assign gain_rdone   = gain_rd_pipe[TABLE_LAT-1];
  assign golden_rdone = golden_rd_pipe[TABLE_LAT-1];
  assign gain_rdata   = gain_rdone ? gain_table[gain_idx_pipe[TABLE_LAT-1]] :
                                     GAIN_WORD_W'({5{table_noise}});
  assign golden_rdata = golden_rdone ? golden_table[golden_idx_pipe[TABLE_LAT-1]] :
                                       ~{5{table_noise}};

  // TABLE READ LATENCY
  // A table read must show done in MEM_STATUS within TABLE_READ_CYCLES of the MEM_CMD write
  // on the register bus.
  localparam int TABLE_READ_CYCLES = 4;
  int cycle;
  int cmd_cycle;
  bit table_read_open;
  int table_reads_timed;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle             <= 0;
      table_read_open   <= 1'b0;
      table_reads_timed <= 0;
    end else begin
      cycle <= cycle + 1;
    end
    if (rst_n && reg_wr && reg_addr == ADDR_MEM_CMD) cmd_cycle <= cycle;
    if (rst_n && (gain_rd || golden_rd)) table_read_open <= 1'b1;
    if (rst_n && table_read_open && !u_regfile.ctl.busy) begin
      table_read_open <= 1'b0;
      table_reads_timed <= table_reads_timed + 1;
      if (!u_regfile.ctl.done) fail("table read not done");
      if (cycle - cmd_cycle > TABLE_READ_CYCLES)
        fail($sformatf("table read done %0d cycles after the command", cycle - cmd_cycle));
    end
  end

  // VARIANT AND SELF-TEST READ MODELS
  // Owners answer from a register in the cycle after o_reg_rd. The answer is valid in that
  // cycle only, and other cycles carry noise without a hit, so a register file that takes it
  // early or late fails.
  logic var_sel;
  logic st_sel;

  assign var_sel = (reg_addr >= ADDR_VAR_FIRST) && (reg_addr <= ADDR_VAR_LAST);
  assign st_sel  = (reg_addr == ADDR_SELFTEST_STATUS);

  always @(posedge clk) begin
    var_rhit  <= rst_n && reg_rd && var_sel;
    var_rdata <= (reg_rd && var_sel) ? (reg_addr[7:0] ^ 8'h5A) : table_noise[7:0];
    st_rhit   <= rst_n && reg_rd && st_sel;
    st_rdata  <= (reg_rd && st_sel) ? 8'h0C : table_noise[15:8];
  end

  // verilator lint_on BLKSEQ

  // HOST PORT
  // Every transfer runs in this one process. The master's bus tasks are inlined where they
  // are called, and a call in each test task made the bench's C++ too large to build quickly.
  bit host_busy = 1'b0;
  bit host_read;
  logic [6:0] host_device;
  reg_addr_t host_addr;
  int host_count;

  initial begin
    forever begin
      wait (host_busy);
      if (host_read) u_master.read_regs(host_device, host_addr, host_count);
      else u_master.write_regs(host_device, host_addr, host_count);
      host_busy = 1'b0;
    end
  end

  task automatic host_transfer(input bit read, input logic [6:0] device, input reg_addr_t addr,
                               input int count);
    host_read   = read;
    host_device = device;
    host_addr   = addr;
    host_count  = count;
    host_busy   = 1'b1;
    wait (!host_busy);
  endtask

  // HOST ACCESS
  task automatic host_write(input reg_addr_t addr, input byte unsigned values[$],
                            input string what);
    foreach (values[i]) u_master.data_buf[i] = values[i];
    host_transfer(1'b0, DEVICE, addr, values.size());
    check_eq({what, ": address ACK"}, u_master.last_ack, 1);
    check_eq({what, ": data ACK"}, u_master.data_ok, 1);
  endtask

  task automatic host_read_check(input reg_addr_t addr, input byte unsigned expected[$],
                                 input string what);
    host_transfer(1'b1, DEVICE, addr, expected.size());
    check_eq({what, ": address ACK"}, u_master.last_ack, 1);
    foreach (expected[i]) begin
      check_eq($sformatf("%s: byte at 0x%04h", what, addr + i), u_master.data_buf[i], expected[i]);
    end
  endtask

  function automatic byte unsigned status_byte();
    return byte'(state) | (init_done << 3) | (alarm << 4) | (refused_sticky << 5) |
        (stuck_sticky << 6) | (selftest_refused_sticky << 7);
  endfunction

  // SDA TIMING
  // Every change of o_sda_oe in a fast-mode or standard-mode transfer is timed from the last
  // fall of SCL at the pin. It must come after the 300 ns hold (UM10204, note on tHD;DAT) and
  // within tVD;DAT and tVD;ACK (UM10204, Table 10). A START or STOP releases SDA at once with
  // SCL high, so a release in a high phase after one is timed from it and allowed 11 periods:
  // the ten edges of the synchronizer, the filter and one register that a register write
  // takes, and the period before edge 0. Every other change in a high phase fails. The glitch
  // cases are not timed, because a pulse on SCL moves its last fall at the pin.
  localparam int SDA_HOLD = 300 * 96 * CLK_PERIOD / 1000;
  localparam int FM_VALID = 900 * 96 * CLK_PERIOD / 1000;
  localparam int SM_VALID = 3450 * 96 * CLK_PERIOD / 1000;
  localparam int CONDITION_RELEASE = 11 * CLK_PERIOD;

  // Standard-mode minimums (UM10204, Table 10): tLOW, tBUF and tSU;STA of 4.7 us, tHIGH,
  // tHD;STA and tSU;STO of 4.0 us
  localparam int SM_LOW = 452;
  localparam int SM_HIGH = 384;

  typedef enum int {
    TIMING_OFF,
    TIMING_FAST,
    TIMING_STANDARD
  } timing_mode_e;

  timing_mode_e sda_timing;
  string timed_transfer_name;
  logic masters_sda;
  time scl_fell;
  time scl_rose;
  time condition_time;
  bit condition_seen;  // START or STOP in this SCL high phase
  string condition_name;
  int bus_byte;
  int bus_bit;  // 0 to 7 for the data bits, 8 for the acknowledge
  bit bus_read;
  string bus_bit_name;
  string bus_last_name;
  int timed_changes;
  int timed_total[3];
  longint delay_min[3];  // of the changes in low phases
  longint delay_max[3];
  int timing_failed;
  int fall_offsets[CLK_PERIOD];  // SCL falls by time units after a rising clock edge

  assign masters_sda = master_sda & fm_sda;

  function automatic string byte_name(input int index, input bit read);
    if (index == 0) return read ? string'("read device address") : string'("device address");
    if (read) return $sformatf("read byte %0d", index - 1);
    if (index == 1) return "register address high byte";
    if (index == 2) return "register address low byte";
    return $sformatf("data byte %0d", index - 3);
  endfunction

  function automatic string bus_phase_name(input int index, input int position, input bit read);
    if (position < 8) return $sformatf("%s bit %0d", byte_name(index, read), 7 - position);
    if (read && index > 0) return {"master acknowledge of ", byte_name(index, read)};
    return {"target ACK of ", byte_name(index, read)};
  endfunction

  function automatic string time_text(input longint units);
    return $sformatf("%0d units (%0.1f periods, %0.1f ns)", units, real'(units) / CLK_PERIOD,
                     real'(units) * 1000.0 / (96 * CLK_PERIOD));
  endfunction

  // Changes of o_sda_oe that a transfer gives: every acknowledge of the target taken and let
  // go, and in a read every change of level between the bits, with SDA let go for each
  // acknowledge of the master
  function automatic int expected_sda_changes(input bit read, input byte unsigned bytes[$]);
    int count;
    bit held;
    if (!read) return 2 * (3 + bytes.size());
    count = 2 * 3 + 1;
    held  = 1'b1;
    foreach (bytes[i]) begin
      for (int b = 7; b >= 0; b--) begin
        if (held == bytes[i][b]) count++;
        held = !bytes[i][b];
      end
      if (held) count++;
      held = 1'b0;
    end
    return count;
  endfunction

  // verilator lint_off BLKSEQ
  // The decoder and the checker note what they see at once for the test thread.

  // BUS DECODER
  // START and STOP are taken from the masters' lines, so that a change of the target's own
  // SDA in a high phase is not mistaken for one.
  always @(negedge scl) begin
    scl_fell = $time;
    condition_seen = 1'b0;
    if (sda_timing != TIMING_OFF) fall_offsets[int'(($time + CLK_PERIOD / 2) % CLK_PERIOD)]++;
    bus_last_name = bus_bit_name;
    if (bus_bit == 8) begin
      bus_bit = 0;
      bus_byte++;
    end else begin
      bus_bit++;
    end
    bus_bit_name = bus_phase_name(bus_byte, bus_bit, bus_read);
  end

  always @(posedge scl) begin
    scl_rose = $time;
    condition_seen = 1'b0;
    if (bus_byte == 0 && bus_bit == 7) bus_read = sda_line;
  end

  always @(masters_sda) begin
    if (scl === 1'b1) begin
      condition_seen = 1'b1;
      condition_time = $time;
      condition_name = masters_sda ? string'("STOP") : string'("START");
      bus_bit_name = condition_name;
      if (!masters_sda) begin
        bus_byte = 0;
        bus_bit  = -1;
        bus_read = 1'b0;
      end
    end
  end

  // CHECKER
  always @(sda_oe) begin
    string action;
    string seen;
    string expected;
    longint delay;
    int valid;
    bit ok;
    if (sda_timing != TIMING_OFF) begin
      valid = sda_timing == TIMING_FAST ? FM_VALID : SM_VALID;
      timed_changes++;
      timed_total[int'(sda_timing)]++;
      if (scl === 1'b0) begin
        action = sda_oe ? {"drives SDA for ", bus_bit_name} :
            {"releases SDA after ", bus_last_name};
        delay = $time - scl_fell;
        ok = delay >= SDA_HOLD && delay <= valid;
        if (delay_max[sda_timing] == 0 || delay < delay_min[sda_timing]) begin
          delay_min[sda_timing] = delay;
        end
        if (delay > delay_max[sda_timing]) delay_max[sda_timing] = delay;
        seen = {time_text(delay), " after SCL fell"};
        expected = $sformatf("%0d to %0d units (300 ns to %s)", SDA_HOLD, valid,
                             sda_timing == TIMING_FAST ? string'("0.9 us") : string'("3.45 us"));
      end else if (!sda_oe && condition_seen) begin
        action = {"releases SDA at the ", condition_name};
        delay = $time - condition_time;
        ok = delay <= CONDITION_RELEASE;
        seen = {time_text(delay), " after the ", condition_name};
        expected = $sformatf("at most %0d units", CONDITION_RELEASE);
      end else begin
        action = {sda_oe ? string'("drives") : string'("releases"),
                  " SDA in the SCL high phase of ", bus_bit_name};
        delay = $time - scl_rose;
        ok = 1'b0;
        seen = {time_text(delay), " after SCL rose"};
        expected = "a change in an SCL low phase only";
      end
      if (!ok) begin
        timing_failed++;
        $display("FAIL %0t SDA timing, %s: target %s at cycle %0d, %s, expected %s", $time,
                 timed_transfer_name, action, cycle, seen, expected);
      end
    end
  end

  // verilator lint_on BLKSEQ

  // TESTS
  task automatic test_not_ready();
    u_master.data_buf[0] = 8'd40;
    host_transfer(1'b0, DEVICE, ADDR_II, 1);
    check_eq("own address NACKed during INIT", u_master.last_ack, 0);
    check_eq("II untouched during INIT", cfg.ii, 32);
  endtask

  task automatic test_registers();
    host_read_check(16'h0000, '{8'h52, VARIANT, 8'h00, status_byte()}, "reset read");
    host_read_check(ADDR_II, '{8'd32, 8'd0, 8'd0}, "datapath reset read");
    host_write(ADDR_II, '{8'd40, 8'd3, 8'd20}, "datapath write");
    check_eq("II written", cfg.ii, 40);
    check_eq("EGRESS_PERIODS written", bank_cfg[0].egress_periods, 3);
    check_eq("EGRESS_STEP written", bank_cfg[0].egress_step, 20);
    host_read_check(ADDR_II, '{8'd40, 8'd3, 8'd20}, "datapath read-back");
    host_read_check(ADDR_BANK, '{8'd0}, "BANK reset read");
    host_write(ADDR_BANK, '{8'd1}, "BANK write");
    check_eq("bank written", active_bank, 1);
    host_read_check(ADDR_BANK, '{8'd1}, "BANK read-back");
    host_write(ADDR_BANK, '{8'd2}, "BANK out of range");
    check_eq("bank kept", active_bank, 1);
    check_eq("BANK refusal sticky", refused_sticky, 1);
    host_write(ADDR_STATUS_CLR, '{8'h20}, "STATUS_CLR after the BANK refusal");
    host_write(ADDR_BANK, '{8'd0}, "BANK back to 0");
    check_eq("bank 0 again", active_bank, 0);
    host_write(ADDR_CTRL, '{8'h02}, "CTRL write");
    check_eq("latent_signed", bank_cfg[0].latent_signed, 1);
    check_eq("run_req", cfg.run_req, 0);
    host_read_check(ADDR_CTRL, '{8'h02, status_byte()}, "CTRL read-back");
    host_read_check(ADDR_CNT_FIRST, '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0},
                    "counters read");
  endtask

  task automatic test_wrong_address();
    logic [6:0] others[3] = '{{4'b1010, STRAP ^ 3'b001}, {4'b1011, STRAP}, 7'h00};
    foreach (others[i]) begin
      u_master.data_buf[0] = 8'd50;
      host_transfer(1'b0, others[i], ADDR_II, 1);
      check_eq($sformatf("address 0x%02h NACKed", others[i]), u_master.last_ack, 0);
      check_eq("II untouched by other device", cfg.ii, 40);
    end
    host_read_check(ADDR_II, '{8'd40}, "read after other devices");
  endtask

  task automatic test_refusal();
    host_write(ADDR_II, '{8'd70}, "II out of range");
    check_eq("II kept", cfg.ii, 40);
    check_eq("write refused sticky", refused_sticky, 1);

    // Only STATUS_CLR clears: bit 5 set in a write to another register leaves the bit
    host_write(ADDR_CTRL, '{8'h22}, "CTRL with bit 5 set");
    check_eq("write refused kept by a write elsewhere", refused_sticky, 1);
    host_read_check(ADDR_STATUS, '{status_byte()}, "STATUS after refusal");
    check_eq("STATUS bit 5", u_master.data_buf[0][5], 1);
    host_write(ADDR_STATUS_CLR, '{8'h20}, "STATUS_CLR");
    check_eq("write refused cleared", refused_sticky, 0);
  endtask

  task automatic test_stuck();
    @(negedge clk);
    stuck_set = 1'b1;
    @(negedge clk);
    stuck_set = 1'b0;
    check_eq("stuck bit sticky", stuck_sticky, 1);
    host_read_check(ADDR_STATUS, '{status_byte()}, "STATUS after a stuck bit");
    check_eq("STATUS bit 6", u_master.data_buf[0][6], 1);
    host_write(ADDR_STATUS_CLR, '{8'h40}, "STATUS_CLR");
    check_eq("stuck bit cleared", stuck_sticky, 0);
  endtask

  task automatic test_spikes();
    u_master.spike_len  = 2;
    u_master.spike_high = 1'b1;
    host_write(ADDR_EGRESS_STEP, '{8'd17}, "write with SCL low spikes");
    check_eq("EGRESS_STEP written under spikes", bank_cfg[0].egress_step, 17);
    host_read_check(ADDR_II, '{8'd40, 8'd3, 8'd17}, "read with SCL low spikes");
    u_master.spike_high = 1'b0;
    host_write(ADDR_EGRESS_STEP, '{8'd11}, "write with SCL high spikes");
    check_eq("EGRESS_STEP written under spikes", bank_cfg[0].egress_step, 11);
    host_read_check(ADDR_II, '{8'd40, 8'd3, 8'd11}, "read with SCL high spikes");
    u_master.spike_len = 0;
  endtask

  task automatic mem_command(input byte unsigned cmd, input byte unsigned expected_status,
                             input string what);
    host_write(ADDR_MEM_CMD, '{cmd}, what);
    host_read_check(ADDR_MEM_STATUS, '{expected_status}, {what, " status"});
  endtask

  task automatic test_memory(input int tile, input bit weight, input int mem_addr);
    logic [56:0] data;
    int data_w;
    byte unsigned bytes[$];
    byte unsigned zeros[$];
    byte unsigned loaded[$];
    logic [MEM_W-1:0] expected_code;
    string what;
    data_w = weight ? 53 : 57;
    data   = 57'({$urandom(), $urandom()});
    data &= (57'(1) << data_w) - 1;
    what = $sformatf("tile %0d %s word %0d", tile, weight ? "weight" : "schedule", mem_addr);
    for (int i = 0; i < 8; i++) bytes.push_back(data[8*i+:8]);
    for (int i = 0; i < 8; i++) zeros.push_back(8'h00);

    // Staging bits above the data width must not reach the codeword
    loaded = bytes;
    for (int b = data_w; b < 64; b++) loaded[b/8][b%8] = 1'($urandom());
    for (int i = 8; i < MEM_DATA_BYTES; i++) loaded.push_back(byte'($urandom()));
    for (int i = 8; i < MEM_DATA_BYTES; i++) bytes.push_back(8'h00);
    for (int i = 8; i < MEM_DATA_BYTES; i++) zeros.push_back(8'h5A);
    host_write(ADDR_MEM_TARGET, '{byte'(tile | (weight << 4)), byte'(mem_addr)}, {what, " select"});
    host_write(ADDR_MEM_DATA_FIRST, loaded, {what, " staging"});
    mem_command(8'h01, 8'h02, {what, " write"});
    expected_code = ref_codeword(data, data_w);
    check_eq({what, " codeword"}, tile_mem[tile][weight][mem_addr], expected_code);
    host_write(ADDR_MEM_DATA_FIRST, zeros, {what, " clear staging"});
    mem_command(8'h02, 8'h02, {what, " read"});
    host_read_check(ADDR_MEM_DATA_FIRST, bytes, {what, " read data"});
  endtask

  task automatic test_staging_upset();
    logic [56:0] data;
    byte unsigned first[$];
    byte unsigned rest[$];
    logic [MEM_W-1:0] expected_code;
    data = 57'h0AB_CDEF_0123_4567;
    for (int i = 0; i < 4; i++) first.push_back(data[8*i+:8]);
    for (int i = 4; i < 8; i++) rest.push_back(data[8*i+:8]);
    host_write(ADDR_MEM_TARGET, '{8'h09, 8'h21}, "upset select");
    host_write(ADDR_MEM_DATA_FIRST, first, "upset first half");

    // Upset one staging copy between transfers
    @(negedge clk);
    u_regfile.g_staging[2].u_byte.copy1_r = ~u_regfile.g_staging[2].u_byte.copy1_r;
    #1 check_eq("staging upset: mismatch", regfile_mismatch, 1);
    check_eq("staging upset voted out", u_regfile.staging[2], data[23:16]);
    @(negedge clk);
    check_eq("staging copy repaired", u_regfile.g_staging[2].u_byte.copy1_r, data[23:16]);

    // Upset the receive shift register in the middle of a data byte
    fork
      host_write(ADDR_MEM_DATA_FIRST + 4, rest, "upset second half");
      begin
        wait (int'(u_i2c.state_r) == 3 && u_i2c.bit_cnt_r == 4'd4);  // receiving a data byte
        @(negedge clk);
        u_i2c.u_rx_shift.copy0_r = ~u_i2c.u_rx_shift.copy0_r;
        #1 check_eq("receive shift upset: mismatch", i2c_mismatch, 1);
      end
    join
    mem_command(8'h01, 8'h02, "upset write");
    expected_code = ref_codeword(data, 57);
    check_eq("codeword after upsets", tile_mem[9][0][6'h21], expected_code);
    check_eq("control upsets counted", u_mon.g_cnt[CNT_CONTROL_UPSETS].u_count.o_q, 2);
  endtask

  localparam int GAIN_BYTES = GAIN_WORD_W / 8;

  task automatic test_gain();
    byte unsigned bytes[$];
    byte unsigned expected[$];
    byte unsigned zeros[$];
    logic [GAIN_WORD_W-1:0] word;
    int count_before;
    for (int i = 0; i < MEM_DATA_BYTES; i++) bytes.push_back(byte'($urandom()));
    for (int i = 0; i < GAIN_BYTES; i++) word[8*i+:8] = bytes[i];
    for (int i = 0; i < MEM_DATA_BYTES; i++) expected.push_back(i < GAIN_BYTES ? bytes[i] : 8'h00);
    for (int i = 0; i < MEM_DATA_BYTES; i++) zeros.push_back(8'hA5);
    count_before = gain_writes;
    host_write(ADDR_MEM_TARGET, '{8'h20, 8'h02}, "gain select");
    host_write(ADDR_MEM_DATA_FIRST, bytes, "gain staging");
    mem_command(8'h01, 8'h02, "gain write");
    check_eq("one gain write", gain_writes, count_before + 1);
    for (int i = 0; i < GAIN_BYTES; i++) begin
      check_eq($sformatf("gain word 2 byte %0d", i), gain_table[2][8*i+:8], word[8*i+:8]);
    end

    // Read-back loads 144 bits and zeros the two staging bytes above them
    host_write(ADDR_MEM_DATA_FIRST, zeros, "gain clear staging");
    mem_command(8'h02, 8'h02, "gain read");
    host_read_check(ADDR_MEM_DATA_FIRST, expected, "gain read data");

    host_write(ADDR_MEM_ADDR, '{8'h04}, "gain index 4");
    mem_command(8'h01, 8'h04, "gain index 4 refused");
    mem_command(8'h02, 8'h04, "gain read index 4 refused");
    check_eq("no gain write on refusal", gain_writes, count_before + 1);
  endtask

  task automatic test_golden();
    byte unsigned bytes[$];
    byte unsigned zeros[$];
    logic [FE_W-1:0] word;
    int count_before;
    int gain_before;
    int reads_before;
    gain_before = gain_writes;
    for (int i = 0; i < MEM_DATA_BYTES; i++) bytes.push_back(byte'($urandom()));
    for (int i = 0; i < MEM_DATA_BYTES; i++) word[8*i+:8] = bytes[i];
    for (int i = 0; i < MEM_DATA_BYTES; i++) zeros.push_back(8'h00);
    count_before = golden_writes;
    host_write(ADDR_MEM_TARGET, '{8'h30, 8'h03}, "golden select");
    host_write(ADDR_MEM_DATA_FIRST, bytes, "golden staging");
    mem_command(8'h01, 8'h02, "golden write");
    check_eq("one golden write", golden_writes, count_before + 1);
    check_word("golden word 3", golden_table[3], word);
    check_eq("no gain write for the golden kind", gain_writes, gain_before);
    host_write(ADDR_MEM_DATA_FIRST, zeros, "golden clear staging");
    reads_before = table_reads;
    mem_command(8'h02, 8'h02, "golden read");
    check_eq("one table read", table_reads, reads_before + 1);
    host_read_check(ADDR_MEM_DATA_FIRST, bytes, "golden read data");
    inject_ue = 1'b1;
    mem_command(8'h02, 8'h12, "golden read with uncorrectable error");
    inject_ue = 1'b0;
    host_write(ADDR_MEM_ADDR, '{8'h04}, "golden index 4");
    mem_command(8'h01, 8'h04, "golden index 4 refused");
    check_eq("no golden write on refusal", golden_writes, count_before + 1);
    state = SEQ_RUN;
    host_write(ADDR_MEM_ADDR, '{8'h01}, "golden index 1");
    mem_command(8'h01, 8'h04, "golden write in RUN refused");
    mem_command(8'h02, 8'h04, "golden read in RUN refused");
    state = SEQ_CONFIG;
    check_eq("no golden write in RUN", golden_writes, count_before + 1);
  endtask

  task automatic test_mem_refusals();
    int count_before;
    host_write(ADDR_MEM_TARGET, '{8'h03, 8'h05}, "refusal select");
    state = SEQ_RUN;
    count_before = commands_seen;
    mem_command(8'h01, 8'h04, "command in RUN");
    check_eq("no tile command in RUN", commands_seen, count_before);
    state = SEQ_CONFIG;
    tile_refuse = 1'b1;
    mem_command(8'h01, 8'h04, "command refused by tile");
    tile_refuse = 1'b0;
    mem_command(8'h03, 8'h04, "write and read together");
    host_write(ADDR_MEM_TARGET, '{8'h03}, "schedule again");
    inject_ce = 1'b1;
    mem_command(8'h02, 8'h0A, "read with corrected error");
    inject_ce = 1'b0;
  endtask

  task automatic test_standard_mode();
    u_master.half = 480;
    u_master.low  = SM_LOW;
    sda_timing = TIMING_STANDARD;
    timed_transfer_name = "standard-mode read of the master model";
    timed_changes = 0;
    host_read_check(16'h0000, '{8'h52, VARIANT}, "standard-mode read");
    check_eq("o_sda_oe changes in the standard-mode read", timed_changes,
             expected_sda_changes(1'b1, '{8'h52, VARIANT}));
    timed_transfer_name = "standard-mode write of the master model";
    timed_changes = 0;
    host_write(ADDR_EGRESS_PERIODS, '{8'd6}, "standard-mode write");
    check_eq("o_sda_oe changes in the standard-mode write", timed_changes,
             expected_sda_changes(1'b0, '{8'd6}));
    sda_timing = TIMING_OFF;
    check_eq("EGRESS_PERIODS in standard mode", bank_cfg[0].egress_periods, 6);
    u_master.half = 20;
    u_master.low  = u_master.FAST_LOW;
  endtask

  // COMMAND PULSES
  int soft_reset_pulses = 0;
  int selftest_pulses = 0;
  int long_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && soft_reset) soft_reset_pulses++;
    if (rst_n && selftest_cmd) selftest_pulses++;
    if (rst_n && $past(soft_reset) && soft_reset) long_pulses++;
    if (rst_n && $past(selftest_cmd) && selftest_cmd) long_pulses++;
  end

  task automatic test_commands();
    host_write(ADDR_CMD, '{8'h01}, "soft reset command");
    check_eq("one soft-reset pulse", soft_reset_pulses, 1);
    check_eq("no self-test pulse", selftest_pulses, 0);
    host_write(ADDR_CMD, '{8'h02}, "self-test command");
    check_eq("one self-test pulse", selftest_pulses, 1);
    host_write(ADDR_CMD, '{8'h03}, "both command bits");
    check_eq("soft reset of both bits", soft_reset_pulses, 2);
    check_eq("self-test dropped with soft reset", selftest_pulses, 1);
    host_write(ADDR_CMD, '{8'h00}, "empty command");
    check_eq("pulses of one cycle", long_pulses, 0);
    check_eq("no pulse on an empty command", soft_reset_pulses + selftest_pulses, 3);
    host_read_check(ADDR_CMD, '{8'h00}, "CMD reads 0");
    check_eq("run request kept by a soft reset", cfg.ii, 40);
  endtask

  task automatic test_selftest_sticky();
    @(negedge clk);
    selftest_refused_set = 1'b1;
    @(negedge clk);
    selftest_refused_set = 1'b0;
    host_read_check(ADDR_STATUS, '{status_byte()}, "STATUS after a refused self-test");
    check_eq("STATUS bit 7", u_master.data_buf[0][7], 1);
    host_write(ADDR_STATUS_CLR, '{8'h70}, "STATUS_CLR of the other bits");
    check_eq("self-test refusal kept", selftest_refused_sticky, 1);
    host_write(ADDR_STATUS_CLR, '{8'h80}, "STATUS_CLR bit 7");
    check_eq("self-test refusal cleared", selftest_refused_sticky, 0);
  endtask

  task automatic test_signature_and_variant();
    host_write(ADDR_SIGNATURE_LO, '{8'h34, 8'h12}, "SIGNATURE write");
    check_eq("SIGNATURE value", signature[0], 16'h1234);
    host_read_check(ADDR_SIGNATURE_LO, '{8'h34, 8'h12, 8'h0C}, "SIGNATURE and SELFTEST_STATUS");
    host_read_check(ADDR_VAR_FIRST, '{8'h5A, 8'h5B, 8'h58}, "variant bus read");
    host_read_check(ADDR_VAR_LAST, '{8'hA5}, "variant bus last address");
    host_read_check(ADDR_VAR_LAST + 1, '{8'h00}, "above the variant bus");
  endtask

  task automatic missing_events(input int n);
    @(negedge clk);
    missing_event = 1'b1;
    repeat (n) @(negedge clk);
    missing_event = 1'b0;
  endtask

  task automatic test_atomic_counter();
    missing_events(16'h01FF);
    host_read_check(ADDR_CNT_MISSING, '{8'hFF}, "low byte alone");
    missing_events(1);
    check_eq("counter moved on", u_mon.count[CNT_MISSING], 16'h0200);
    host_read_check(ADDR_CNT_MISSING + 1, '{8'h01}, "high byte from the snapshot");

    // The read-ahead of that transfer read the low byte of DROPPED and took the snapshot
    host_read_check(ADDR_CNT_MISSING + 1, '{8'h02}, "live high byte after the read-ahead");

    // The count crosses 0x02FF to 0x0300 between the two bytes of one read
    missing_events(16'h00FF);
    fork
      host_read_check(ADDR_CNT_MISSING, '{8'hFF, 8'h02}, "two-byte read across a carry");
      begin
        wait (reg_rd && reg_addr == ADDR_CNT_MISSING);
        missing_events(1);
      end
    join
    check_eq("carry happened during the read", u_mon.count[CNT_MISSING], 16'h0300);
    host_read_check(ADDR_CNT_MISSING, '{8'h00, 8'h03}, "two-byte read after the carry");
    host_read_check(ADDR_CNT_DROPPED + 1, '{8'h00}, "other counter high byte");
    host_write(ADDR_CMD, '{8'h01}, "soft reset clears the frame-path counters");
    check_eq("MISSING cleared", u_mon.count[CNT_MISSING], 0);
    host_read_check(ADDR_CNT_MISSING + 1, '{8'h00}, "high byte after soft reset");
  endtask

  // TMR OF THE BUS STATE MACHINE
  // Filtered SCL, SDA enable and transmit byte, counted from the low end of the control state
  // (the transmit byte and SDA enable sit above the two strobes and the read delay line)
  localparam int I2C_SCL_BIT = 22 + BUS_RD_LAT;
  localparam logic [I2C_SCL_BIT:0] TX_UPSET_MASK = ((I2C_SCL_BIT + 1)'(1) << I2C_SCL_BIT) |
      ((I2C_SCL_BIT + 1)'(9'h1FF) << (BUS_RD_LAT + 2));
  task automatic test_i2c_upsets();
    int upsets_before;
    upsets_before = u_mon.count[CNT_CONTROL_UPSETS];
    fork
      host_write(ADDR_EGRESS_STEP, '{8'd9}, "write under a state upset");
      begin
        wait (int'(u_i2c.state_r) == 3 && u_i2c.bit_cnt_r == 4'd3);
        @(negedge clk);
        u_i2c.u_ctl.copy2_r = ~u_i2c.u_ctl.copy2_r;
        #1 check_eq("state upset: mismatch", i2c_mismatch, 1);
      end
    join
    check_eq("write completed under a state upset", bank_cfg[0].egress_step, 9);
    fork
      host_read_check(ADDR_II, '{8'd40, 8'd6, 8'd9}, "read under a transmit upset");
      begin
        wait (int'(u_i2c.state_r) == 5 && u_i2c.bit_cnt_r == 4'd2);  // sending a data byte
        @(negedge clk);
        u_i2c.u_ctl.copy0_r = u_i2c.u_ctl.copy0_r ^ TX_UPSET_MASK;
        #1 check_eq("transmit upset: mismatch", i2c_mismatch, 1);
      end
    join
    check_eq("state upsets counted", u_mon.count[CNT_CONTROL_UPSETS], upsets_before + 2);
  endtask

  task automatic test_mem_status_upset();
    host_write(ADDR_MEM_TARGET, '{8'h05, 8'h07}, "status upset select");
    fork
      host_write(ADDR_MEM_CMD, '{8'h02}, "read under a status upset");
      begin
        wait (u_regfile.ctl.busy);
        @(negedge clk);
        u_regfile.u_ctl.copy1_r = ~u_regfile.u_ctl.copy1_r;
        #1 check_eq("status upset: mismatch", regfile_mismatch, 1);
      end
    join
    host_read_check(ADDR_MEM_STATUS, '{8'h02}, "command done under a status upset");
  endtask

  // STAGING BYTES KEPT
  // While staging_watch is set, the voted staging bytes are compared with the model at every
  // falling edge, so a change while a command is busy is seen even when a later load undoes
  // it before the host reads the bytes back.
  byte unsigned staging_model[MEM_DATA_BYTES];
  bit staging_watch = 1'b0;
  bit staging_flagged;
  int staging_watched;

  initial begin
    forever begin
      wait (staging_watch);
      staging_flagged = 1'b0;
      while (staging_watch) begin
        @(negedge clk);
        staging_watched++;
        for (int k = 0; k < MEM_DATA_BYTES && !staging_flagged; k++) begin
          if (u_regfile.staging[k] !== staging_model[k]) begin
            staging_flagged = 1'b1;
            fail($sformatf("staging byte %0d changed at cycle %0d (busy %0d): got 0x%02h, expected 0x%02h",
                           k, cycle, u_regfile.ctl.busy, u_regfile.staging[k], staging_model[k]));
          end
        end
      end
    end
  end

  localparam int KEPT_STEPS = 11;

  // One load written to three words (a schedule word, the same address in the other bank and
  // a weight word of another tile), then commands that complete no read: a read and a write
  // refused by the tile, both command bits, a read that times out at a silent tile, a gain
  // table write, a gain read of index 4 and a golden table write. Last a read that completes.
  // The steps run in one loop, so each transfer has one call site and is inlined once.
  task automatic test_staging_kept();
    byte unsigned target[KEPT_STEPS];
    byte unsigned word_addr[KEPT_STEPS];
    byte unsigned cmd[KEPT_STEPS];
    byte unsigned status[KEPT_STEPS];
    byte unsigned expected[$];
    logic [MEM_DATA_W-1:0] loaded;
    logic [MEM_W-1:0] expected_code;
    int tile_a;
    int tile_b;
    int addr_a;
    int addr_b;
    int table_idx;
    int commands_before;
    int gain_before;
    int golden_before;
    int data_w;
    byte unsigned sched_a;
    byte unsigned weight_b;
    byte unsigned word_a;
    byte unsigned word_b;
    byte unsigned word_table;
    bit tile_cmd;
    string what;

    tile_a = $urandom_range(TILES - 1);
    tile_b = (tile_a + 1 + $urandom_range(TILES - 2)) % TILES;
    addr_a = $urandom_range(MEM_DEPTH - 1);
    addr_b = $urandom_range(MEM_DEPTH - 1);
    table_idx = $urandom_range(FE_WORDS - 1);
    sched_a = byte'(tile_a);
    weight_b = byte'(tile_b | 8'h10);
    word_a = byte'(addr_a);
    word_b = byte'(addr_b);
    word_table = byte'(table_idx);
    target = '{sched_a, sched_a, weight_b, weight_b, weight_b, weight_b, sched_a, sched_a | 8'h20,
               8'h20, weight_b | 8'h20, sched_a};
    word_addr = '{word_a, word_a ^ byte'(BANK_DEPTH), word_b, word_b, word_b, word_b, word_a,
                  word_table, 8'd4, word_table ^ 8'd1, word_a ^ byte'(BANK_DEPTH)};
    cmd = '{8'h01, 8'h01, 8'h01, 8'h02, 8'h01, 8'h03, 8'h02, 8'h01, 8'h02, 8'h01, 8'h02};
    status = '{8'h02, 8'h02, 8'h02, 8'h04, 8'h04, 8'h04, 8'h04, 8'h02, 8'h04, 8'h02, 8'h02};
    for (int k = 0; k < MEM_DATA_BYTES; k++) begin
      staging_model[k] = byte'($urandom());
      loaded[8*k+:8] = staging_model[k];
      expected.push_back(staging_model[k]);
    end
    host_write(ADDR_MEM_DATA_FIRST, expected, "kept: load staging");

    for (int s = 0; s < KEPT_STEPS; s++) begin
      tile_cmd = target[s][5] == 1'b0;
      data_w = target[s][4] ? rp_sched_pkg::WGT_DATA_W : rp_sched_pkg::SCHED_DATA_W;
      what = $sformatf("kept step %0d, MEM_TARGET 0x%02h MEM_ADDR %0d MEM_CMD 0x%02h", s,
                       target[s], word_addr[s], cmd[s]);
      if (s == 0 || target[s] != target[s-1]) begin
        host_write(ADDR_MEM_TARGET, '{target[s], word_addr[s]}, {what, ": select"});
      end else if (word_addr[s] != word_addr[s-1]) begin
        host_write(ADDR_MEM_ADDR, '{word_addr[s]}, {what, ": MEM_ADDR alone"});
      end
      tile_refuse = s == 3 || s == 4;
      tile_silent = s == 6;
      commands_before = commands_seen;
      gain_before = gain_writes;
      golden_before = golden_writes;

      // Only the last step completes a read
      staging_watch = s < KEPT_STEPS - 1;
      mem_command(cmd[s], status[s], what);
      tile_refuse = 1'b0;
      tile_silent = 1'b0;
      check_eq({what, ": commands at the tile"}, commands_seen,
               commands_before + (tile_cmd && cmd[s] != 8'h03));
      if (s < 3) begin
        expected_code = ref_codeword(loaded[rp_sched_pkg::SCHED_DATA_W-1:0] &
                                     ((rp_sched_pkg::SCHED_DATA_W'(1) << data_w) - 1), data_w);
        check_eq({what, ": codeword of the loaded data"},
                 tile_mem[target[s][3:0]][target[s][4]][word_addr[s]], expected_code);
      end
      check_eq({what, ": gain writes"}, gain_writes, gain_before + (s == 7));
      check_eq({what, ": golden writes"}, golden_writes, golden_before + (s == 9));
      if (s == 7) check_word({what, ": gain word"}, FE_W'(gain_table[table_idx]),
                             FE_W'(loaded[GAIN_WORD_W-1:0]));
      if (s == 9) check_word({what, ": golden word"}, golden_table[table_idx ^ 1],
                             loaded[FE_W-1:0]);
      if (s == KEPT_STEPS - 1) begin
        for (int k = 0; k < MEM_DATA_BYTES; k++) begin
          staging_model[k] = 8'(rp_sched_pkg::SCHED_DATA_W'(loaded) >> (8 * k));
        end
      end
      expected.delete();
      foreach (staging_model[k]) expected.push_back(staging_model[k]);
      host_read_check(ADDR_MEM_DATA_FIRST, expected, {what, ": staging bytes"});
      staging_watch = 1'b0;
    end
    check_eq("kept: cycles watched", staging_watched > 0, 1);
  endtask

  // FAST-MODE MASTER
  // Every phase is at its fast-mode minimum (UM10204, Table 10): tLOW and tBUF of 1.3 us,
  // tHIGH, tHD;STA, tSU;STA and tSU;STO of 0.6 us. SCL then runs at 525 kHz, above fSCL,
  // which only leaves the target less time. SDA changes in the middle of the low phase. The
  // SDA timing test runs the same plan at the standard-mode minimums.
  localparam int FM_LOW = 125;
  localparam int FM_HIGH = 58;

  int plan_low = FM_LOW;  // tLOW and tBUF
  int plan_high = FM_HIGH;  // tHIGH, tHD;STA and tSU;STO
  int plan_setup = FM_HIGH;  // tSU;STA

  typedef enum int {
    PH_BUS_FREE,
    PH_START,
    PH_ADDR_BIT,
    PH_WRITE_BIT,
    PH_TARGET_ACK,
    PH_MASTER_ACK,
    PH_READ_BIT,
    PH_RESTART,
    PH_STOP
  } phase_class_e;
  localparam int PHASE_CLASSES = 9;

  typedef struct {
    phase_class_e cls;
    string        name;
    bit           scl;
    int           cycles;
    bit           sda_early;  // master's SDA before the middle of the phase
    bit           sda;        // master's SDA from the middle on
    bit           target;     // the bit belongs to the target
    bit           level;      // the bit's level on the bus
    int           extra;      // time units added at the end of the phase
  } phase_t;

  phase_t plan[$];
  phase_t fm_phase;
  int fm_index = -1;  // phase being run, -1 between transfers
  byte unsigned fm_read[$];
  logic [23:0] fm_writes[$];  // {address, data} of every register write
  string problems[$];
  int owner_flagged;

  function automatic void plan_phase(input phase_class_e cls, input string name,
                                     input bit scl_level, input int cycles, input bit sda,
                                     input bit target = 1'b0, input bit level = 1'b1);
    phase_t ph;
    ph.cls = cls;
    ph.name = name;
    ph.scl = scl_level;
    ph.cycles = cycles;
    ph.sda_early = (scl_level || plan.size() == 0) ? sda : plan[$].sda;
    ph.sda = sda;
    ph.target = target;
    ph.level = level;
    ph.extra = 0;
    plan.push_back(ph);
  endfunction

  // In a read byte the target sends the bits and the master gives ack_level
  function automatic void plan_byte(input phase_class_e cls, input string name,
                                    input byte unsigned value, input bit read = 1'b0,
                                    input bit ack_level = 1'b0);
    string ack_name;
    for (int i = 7; i >= 0; i--) begin
      string bit_name;
      bit_name = $sformatf("%s bit %0d", name, i);
      plan_phase(cls, {bit_name, ", SCL low"}, 1'b0, plan_low, read | value[i], read, value[i]);
      plan_phase(cls, {bit_name, ", SCL high"}, 1'b1, plan_high, read | value[i], read, value[i]);
    end
    if (read) begin
      ack_name = {ack_level ? string'("master NACK of ") : string'("master ACK of "), name};
      plan_phase(PH_MASTER_ACK, {ack_name, ", SCL low"}, 1'b0, plan_low, ack_level, 1'b0,
                 ack_level);
      plan_phase(PH_MASTER_ACK, {ack_name, ", SCL high"}, 1'b1, plan_high, ack_level, 1'b0,
                 ack_level);
    end else begin
      ack_name = {"target ACK of ", name};
      plan_phase(PH_TARGET_ACK, {ack_name, ", SCL low"}, 1'b0, plan_low, 1'b1, 1'b1, 1'b0);
      plan_phase(PH_TARGET_ACK, {ack_name, ", SCL high"}, 1'b1, plan_high, 1'b1, 1'b1, 1'b0);
    end
  endfunction

  // The low phase of the first bit after a START belongs to the START
  function automatic void plan_address(input phase_class_e start_cls, input bit read);
    int first;
    string name;
    first = plan.size();
    name  = read ? string'("read device address") : string'("device address");
    plan_byte(PH_ADDR_BIT, name, {DEVICE, read});
    plan[first].cls  = start_cls;
    plan[first].name = {plan[first].name, " after START"};
  endfunction

  // A write carries data bytes after the register address. A read takes the bytes after a
  // repeated START, and they are what the target is expected to send.
  function automatic void plan_transfer(input bit read, input reg_addr_t addr,
                                        input byte unsigned bytes[$]);
    string name;
    plan.delete();
    plan_phase(PH_BUS_FREE, "bus free before START", 1'b1, plan_low, 1'b1);
    plan_phase(PH_START, "START hold", 1'b1, plan_high, 1'b0);
    plan_address(PH_START, 1'b0);
    plan_byte(PH_WRITE_BIT, "register address high byte", addr[15:8]);
    plan_byte(PH_WRITE_BIT, "register address low byte", addr[7:0]);
    if (read) begin
      plan_phase(PH_RESTART, "SCL low before repeated START", 1'b0, plan_low, 1'b1);
      plan_phase(PH_RESTART, "repeated START setup", 1'b1, plan_setup, 1'b1);
      plan_phase(PH_RESTART, "repeated START hold", 1'b1, plan_high, 1'b0);
      plan_address(PH_RESTART, 1'b1);
    end
    foreach (bytes[i]) begin
      name = $sformatf("%s byte %0d", read ? string'("read") : string'("data"), i);
      plan_byte(read ? PH_READ_BIT : PH_WRITE_BIT, name, bytes[i], read, i == bytes.size() - 1);
    end
    plan_phase(PH_STOP, "SCL low before STOP", 1'b0, plan_low, 1'b0);
    plan_phase(PH_STOP, "STOP setup", 1'b1, plan_high, 1'b0);
    plan_phase(PH_BUS_FREE, "bus free after STOP", 1'b1, plan_low, 1'b1);
  endfunction

  // verilator lint_off ZERODLY
  // None of the computed delays here or in the pulse injection is zero.

  // The plan runs to its end whatever the target answers, so a pulse always meets the phase
  // it was drawn for.
  task automatic run_plan();
    byte unsigned value;
    int bits;
    fm_read.delete();
    bits = 0;
    @(negedge clk);
    foreach (plan[i]) begin
      fm_phase = plan[i];
      fm_index = i;
      fm_scl   = plan[i].scl;
      fm_sda   = plan[i].sda_early;
      #(plan[i].cycles / 2 * CLK_PERIOD);
      fm_sda = plan[i].sda;
      if (plan[i].scl && plan[i].cls == PH_READ_BIT) begin
        value = {value[6:0], sda_quiet};
        bits++;
        if (bits % 8 == 0) fm_read.push_back(value);
      end
      #((plan[i].cycles - plan[i].cycles / 2) * CLK_PERIOD + plan[i].extra);
    end
    fm_index = -1;
  endtask

  // Clocks SCL until the target lets SDA go, then gives a STOP
  task automatic clear_bus();
    @(negedge clk);
    for (int i = 0; i < 9 && !sda_quiet; i++) begin
      fm_scl = 1'b0;
      #(FM_LOW * CLK_PERIOD);
      fm_scl = 1'b1;
      #(FM_HIGH * CLK_PERIOD);
    end
    fm_scl = 1'b0;
    #(FM_LOW / 2 * CLK_PERIOD);
    fm_sda = 1'b0;
    #((FM_LOW - FM_LOW / 2) * CLK_PERIOD);
    fm_scl = 1'b1;
    #(FM_HIGH * CLK_PERIOD);
    fm_sda = 1'b1;
    #(FM_LOW * CLK_PERIOD);
  endtask

  // verilator lint_off BLKSEQ
  // The monitors note what they see at once for the test thread.

  // BIT OWNERSHIP
  // While the master holds SCL high, the target drives SDA in its own bits only, and there at
  // the bit's level. Each phase is reported once.
  always @(posedge clk) begin
    if (fm_index >= 0 && fm_index != owner_flagged && fm_phase.scl &&
        sda_oe !== (fm_phase.target && !fm_phase.level)) begin
      owner_flagged = fm_index;
      problems.push_back(
          {"target ", sda_oe ? string'("pulls") : string'("releases"), " SDA in ", fm_phase.name});
    end
  end

  always @(posedge clk) begin
    if (fm_index >= 0 && bus_wr) fm_writes.push_back({bus_addr, bus_wdata});
  end

  // verilator lint_on BLKSEQ

  // PULSE INJECTION
  localparam int WIDTHS = 6;  // seen by 1 to 5 rising edges, then 50 ns at any phase
  localparam int MARGIN = 2;  // cycles between a pulse and the ends of its phase
  localparam int TARGET_SDA_EDGE = 30;  // edge after the one that samples SCL low

  typedef struct {
    bit sda;
    bit high;
    int phase;   // plan phase, -1 for no pulse
    int start;   // time units from the start of the phase
    int length;  // time units
    int width;
  } pulse_t;

  pulse_t pulse;

  function automatic void set_pulse(input bit on);
    scl_pull    = on && !pulse.sda && !pulse.high;
    scl_release = on && !pulse.sda && pulse.high;
    sda_pull    = on && pulse.sda && !pulse.high;
    sda_release = on && pulse.sda && pulse.high;
  endfunction

  task automatic inject_pulse();
    if (pulse.phase < 0) return;
    wait (fm_index == pulse.phase);
    #(pulse.start);
    set_pulse(1'b1);
    #(pulse.length);
    set_pulse(1'b0);
  endtask

  // verilator lint_on ZERODLY

  // Rising clock edges inside a pulse that starts offset units after a falling edge, or -1
  // when an end of the pulse meets an edge
  function automatic int edges_seen(input int offset, input int length);
    int count;
    count = 0;
    for (int t = CLK_PERIOD / 2; t <= offset + length; t += CLK_PERIOD) begin
      if (t == offset || t == offset + length) return -1;
      if (t > offset) count++;
    end
    return count;
  endfunction

  // Where the target holds SDA low no pulse shows. Elsewhere the pulse goes against the
  // master's level. In a low phase both have changed SDA for this phase's bit before the pulse
  // starts (see draw_pulse).
  function automatic bit sda_pulse_shows(input phase_t ph);
    return !(ph.target && !ph.level);
  endfunction

  // Picks a phase of the class and SCL level in which the pulse shows, and a place and
  // sub-cycle phase in it. An SDA pulse in a low phase goes after the master's change in the
  // middle and after the target's change at edge 30, which comes 30.5 periods into a phase
  // that starts at a falling clock edge. At FM_LOW the middle is the later of the two.
  function automatic bit draw_pulse(input bit on_sda, input int width, input phase_class_e cls,
                                    input bit scl_level);
    int eligible[$];
    int offset;
    int seen;
    int first;
    int last;
    bit shows;
    foreach (plan[i]) begin
      shows = !on_sda || sda_pulse_shows(plan[i]);
      if (shows && plan[i].cls == cls && plan[i].scl == scl_level) eligible.push_back(i);
    end
    if (eligible.size() == 0) return 1'b0;
    pulse.sda   = on_sda;
    pulse.width = width;
    pulse.phase = eligible[$urandom_range(eligible.size()-1)];
    pulse.high = on_sda ? !plan[pulse.phase].sda : !plan[pulse.phase].scl;
    pulse.length = width < WIDTHS - 1 ? (width + 1) * CLK_PERIOD - 2 : PULSE_50NS;
    do begin
      offset = $urandom_range(CLK_PERIOD - 1);
      seen   = edges_seen(offset, pulse.length);
    end while (seen < 0 || (width < WIDTHS - 1 && seen != width + 1));
    first = MARGIN;
    if (on_sda && !plan[pulse.phase].scl) begin
      first += plan[pulse.phase].cycles / 2 > TARGET_SDA_EDGE + 1 ?
          plan[pulse.phase].cycles / 2 : TARGET_SDA_EDGE + 1;
    end
    last = plan[pulse.phase].cycles - MARGIN - (offset + pulse.length + CLK_PERIOD - 1) /
        CLK_PERIOD;
    pulse.start = $urandom_range(last, first) * CLK_PERIOD + offset;
    return 1'b1;
  endfunction

  function automatic string pulse_text(input bit read);
    string text;
    text = {pulse.sda ? "SDA" : "SCL", " pulled ", pulse.high ? string'("high") : string'("low")};
    if (pulse.width < WIDTHS - 1) text = {text, $sformatf(" for %0d cycles", pulse.width + 1)};
    else text = {text, " for 50 ns"};
    return $sformatf(
        "%s at cycle %0.1f of %s, in a %s",
        text,
        real'(pulse.start) / CLK_PERIOD,
        plan[pulse.phase].name,
        read ? string'("read") : string'("write")
    );
  endfunction

  function automatic string bytes_text(input byte unsigned bytes[$]);
    string text;
    text = "";
    foreach (bytes[i]) text = {text, $sformatf(" %02h", bytes[i])};
    return bytes.size() == 0 ? " none" : text;
  endfunction

  function automatic string writes_text(input logic [23:0] writes[$]);
    string text;
    text = "";
    foreach (writes[i]) text = {text, $sformatf(" %04h=%02h", writes[i][23:8], writes[i][7:0])};
    return writes.size() == 0 ? " none" : text;
  endfunction

  // Runs the plan with the pulse and notes every way in which the transfer differs from one
  // without it
  task automatic glitch_transfer(input bit read, input reg_addr_t addr,
                                 input byte unsigned bytes[$]);
    logic [23:0] expected_writes[$];
    bit same;
    problems.delete();
    fm_writes.delete();
    owner_flagged = -1;
    fork
      inject_pulse();
      run_plan();
    join
    if (read) begin
      same = fm_read.size() == bytes.size();
      foreach (bytes[i]) if (same && fm_read[i] != bytes[i]) same = 1'b0;
      if (!same) begin
        problems.push_back({"read", bytes_text(fm_read), ", expected", bytes_text(bytes)});
      end
    end else begin
      foreach (bytes[i]) expected_writes.push_back({addr + reg_addr_t'(i), bytes[i]});
    end
    same = fm_writes.size() == expected_writes.size();
    foreach (expected_writes[i]) if (same && fm_writes[i] != expected_writes[i]) same = 1'b0;
    if (!same) begin
      problems.push_back(
          {"register writes", writes_text(fm_writes), ", expected", writes_text(expected_writes)});
    end
    if (!read && addr == ADDR_SIGNATURE_LO && signature[0] != {bytes[1], bytes[0]}) begin
      problems.push_back($sformatf(
                         "SIGNATURE %04h, expected %02h%02h", signature[0], bytes[1], bytes[0]));
    end
  endtask

  // GLITCH TESTS
  // One pulse per transfer. Lines and widths take turns. Each line deals its phase classes
  // with either SCL level from a shuffled deck, and the phase, the place in it and the
  // sub-cycle phase are drawn. Each transfer writes SIGNATURE or reads it back, and the next
  // transfer shows that the target came out of the pulse in step with the bus.
  localparam int GLITCH_CASES = 144;
  int glitch_run[2][WIDTHS];
  int glitch_failed[2][WIDTHS];

  // Every class at both SCL levels, except where no pulse on the line can show. A card is
  // twice the class plus the level.
  function automatic void deal_classes(input bit on_sda, input int count, output int deck[$]);
    int cards[$];
    int swap;
    int j;
    for (int c = 0; c < PHASE_CLASSES; c++) begin
      if (on_sda && c == PH_TARGET_ACK) continue;
      cards.push_back(2 * c + 1);
      if (c != PH_BUS_FREE) cards.push_back(2 * c);
    end
    deck.delete();
    for (int i = 0; i < count; i++) deck.push_back(cards[i%cards.size()]);
    for (int i = count - 1; i > 0; i--) begin
      j = $urandom_range(i);
      swap = deck[i];
      deck[i] = deck[j];
      deck[j] = swap;
    end
  endfunction

  function automatic string tally_text(input int line);
    string text;
    text = "";
    for (int w = 0; w < WIDTHS; w++) begin
      text = {text, $sformatf(" %0d/%0d", glitch_run[line][w], glitch_failed[line][w])};
    end
    return text;
  endfunction

  task automatic test_glitches();
    byte unsigned bytes[$];
    logic [15:0] sig_value;
    reg_addr_t addr;
    bit read;
    bit random;
    bit on_sda;
    bit drawn;
    int n;
    int width;
    int failed;
    int card;
    int recovery;
    int scl_deck[$];
    int sda_deck[$];
    phase_class_e cls;
    failed   = 0;
    recovery = 0;
    deal_classes(1'b0, GLITCH_CASES / 2, scl_deck);
    deal_classes(1'b1, GLITCH_CASES / 2, sda_deck);

    // Case -1 writes the first value and case GLITCH_CASES + 1 reads the last one, both
    // without a pulse. A failed case is followed by two writes that set HOST_BANK and
    // SIGNATURE again, so the next case starts from a known state.
    n = -1;
    while (n <= GLITCH_CASES + 1) begin
      pulse.phase = -1;
      addr = recovery == 2 ? ADDR_HOST_BANK : ADDR_SIGNATURE_LO;
      read = recovery == 0 && n > GLITCH_CASES;
      random = recovery == 0 && n > 0 && n <= GLITCH_CASES;
      on_sda = n[0];
      width = (n - 1) / 2 % WIDTHS;
      card = 0;
      if (random) card = on_sda ? sda_deck[(n-1)/2] : scl_deck[(n-1)/2];
      cls   = phase_class_e'(card / 2);
      drawn = 1'b0;
      for (int tries = 0; tries < 100 && !drawn; tries++) begin
        if (random) begin
          read = cls inside {PH_MASTER_ACK, PH_READ_BIT, PH_RESTART};
          read |= $urandom_range(1) == 1;
        end
        if (recovery == 2) bytes = '{8'h00};
        else if (read || recovery == 1) bytes = '{sig_value[7:0], sig_value[15:8]};
        else bytes = '{byte'($urandom()), byte'($urandom())};
        plan_transfer(read, addr, bytes);
        drawn = !random || draw_pulse(on_sda, width, cls, card[0]);
      end
      if (!drawn) fail($sformatf("no phase for glitch case %0d", n));

      // SCL pulled high for four cycles across the master's first SDA change after START
      if (n == 0 && recovery == 0) begin
        width        = 3;
        pulse.sda    = 1'b0;
        pulse.high   = 1'b1;
        pulse.phase  = 2;
        pulse.start  = 60 * CLK_PERIOD;
        pulse.length = 4 * CLK_PERIOD;
        pulse.width  = width;
      end

      glitch_transfer(read, addr, bytes);
      if (!read && addr == ADDR_SIGNATURE_LO) sig_value = {bytes[1], bytes[0]};
      if (pulse.phase >= 0) glitch_run[pulse.sda][width]++;
      if (problems.size() > 0) begin
        failed++;
        if (recovery > 0) begin
          $display("FAIL glitch recovery after case %0d: %s", n, problems[0]);
        end else if (pulse.phase >= 0) begin
          glitch_failed[pulse.sda][width]++;
          $display("FAIL glitch case %0d, %s: %s", n, pulse_text(read), problems[0]);
        end else begin
          $display("FAIL glitch transfer without a pulse: %s", problems[0]);
        end
        for (int i = 1; i < problems.size() && i < 4; i++) $display("  and %s", problems[i]);
        if (problems.size() > 4) $display("  and %0d more", problems.size() - 4);
      end

      if (recovery > 0) begin
        recovery--;
      end else if (problems.size() > 0) begin
        clear_bus();
        recovery = 2;
      end
      if (recovery == 0) n++;
    end

    // Every failed case is listed above, so they bypass the stop after MAX_ERRORS
    checks += GLITCH_CASES + 3;
    errors += failed;
    $display(
        "glitch: %0d cases, %0d failures; cases/failures at 1 to 5 cycles and 50 ns: SCL%s, SDA%s",
        GLITCH_CASES + 1, failed, tally_text(0), tally_text(1));
  endtask

  // SDA TIMING TESTS
  // Writes of SIGNATURE and reads of it with SELFTEST_STATUS in fast and standard mode, run
  // after the glitch cases so that their draws stay as they were. Every phase is lengthened
  // by 1 to CLK_PERIOD - 1 time units, drawn per phase, so SCL falls anywhere in the clock
  // period.
  localparam int FM_TIMED_PAIRS = 4;
  localparam int SM_TIMED_PAIRS = 2;

  function automatic string timing_text();
    string text;
    text = "";
    for (int m = TIMING_FAST; m <= TIMING_STANDARD; m++) begin
      text = {text, $sformatf("; %s mode %0d changes, %0d to %0d units (%0.1f to %0.1f ns)",
                              m == TIMING_FAST ? string'("fast") : string'("standard"),
                              timed_total[m], delay_min[m], delay_max[m],
                              real'(delay_min[m]) * 1000.0 / (96 * CLK_PERIOD),
                              real'(delay_max[m]) * 1000.0 / (96 * CLK_PERIOD))};
    end
    text = {text, " after SCL fell; SCL falls at 0 to 9 units after a rising clock edge:"};
    foreach (fall_offsets[i]) text = {text, $sformatf(" %0d", fall_offsets[i])};
    return text;
  endfunction

  task automatic timed_transfer(input timing_mode_e mode, input bit read, input int index,
                                input byte unsigned bytes[$]);
    plan_low   = mode == TIMING_FAST ? FM_LOW : SM_LOW;
    plan_high  = mode == TIMING_FAST ? FM_HIGH : SM_HIGH;
    plan_setup = mode == TIMING_FAST ? FM_HIGH : SM_LOW;
    plan_transfer(read, ADDR_SIGNATURE_LO, bytes);
    foreach (plan[i]) plan[i].extra = $urandom_range(CLK_PERIOD - 1, 1);
    timed_transfer_name = $sformatf("%s %s %0d",
                                    mode == TIMING_FAST ? string'("fast-mode") :
                                    string'("standard-mode"),
                                    read ? string'("read") : string'("write"), index);
    pulse.phase = -1;
    timed_changes = 0;
    sda_timing = mode;
    glitch_transfer(read, ADDR_SIGNATURE_LO, bytes);
    sda_timing = TIMING_OFF;
    checks++;
    foreach (problems[i]) fail({timed_transfer_name, ": ", problems[i]});
    check_eq({timed_transfer_name, ": o_sda_oe changes"}, timed_changes,
             expected_sda_changes(read, bytes));
    plan_low   = FM_LOW;
    plan_high  = FM_HIGH;
    plan_setup = FM_HIGH;
  endtask

  // Bit 0 of the low byte is 0, so that SDA is let go for the master's acknowledge of read
  // byte 0. SELFTEST_STATUS reads 0x0C, so it is let go for the final NACK as well.
  task automatic test_sda_timing();
    byte unsigned bytes[$];
    timing_mode_e mode;
    for (int m = 0; m < 2; m++) begin
      mode = m == 0 ? TIMING_FAST : TIMING_STANDARD;
      for (int i = 0; i < (m == 0 ? FM_TIMED_PAIRS : SM_TIMED_PAIRS); i++) begin
        bytes = '{byte'($urandom()) & 8'hFE, byte'($urandom())};
        timed_transfer(mode, 1'b0, i, bytes);
        timed_transfer(mode, 1'b1, i, '{bytes[0], bytes[1], 8'h0C});
      end
    end
    foreach (fall_offsets[i]) begin
      check_eq($sformatf("SCL falls %0d units after a rising clock edge", i), fall_offsets[i] > 0,
               1);
    end
  endtask

  // SEQUENCE
  initial begin
    stuck_set = 1'b0;
    selftest_refused_set = 1'b0;
    missing_event = 1'b0;
    void'($urandom(SEED));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    test_not_ready();
    state = SEQ_CONFIG;
    init_done = 1'b1;
    test_registers();
    test_wrong_address();
    test_refusal();
    test_stuck();
    test_spikes();
    for (int t = 0; t < 3; t++) begin
      test_memory($urandom_range(TILES - 1), 1'b0, $urandom_range(MEM_DEPTH - 1));
      test_memory($urandom_range(TILES - 1), 1'b1, $urandom_range(MEM_DEPTH - 1));
    end
    test_memory(TILES - 1, 1'b0, BANK_DEPTH);
    test_memory(0, 1'b1, MEM_DEPTH - 1);
    test_memory(5, 1'b0, BANK_DEPTH - 1);
    test_staging_upset();
    test_gain();
    test_golden();
    test_mem_refusals();
    test_standard_mode();
    test_commands();
    test_selftest_sticky();
    test_signature_and_variant();
    test_atomic_counter();
    test_i2c_upsets();
    test_mem_status_upset();
    test_glitches();
    test_sda_timing();

    // Last, so that the draws of the tests above stay as they were
    test_staging_kept();
    checks += timed_total[TIMING_FAST] + timed_total[TIMING_STANDARD];
    errors += timing_failed;
    $display("SDA timing: %0d changes of o_sda_oe, %0d failures%s",
             timed_total[TIMING_FAST] + timed_total[TIMING_STANDARD], timing_failed,
             timing_text());
    check_eq("no monitor upset", mon_mismatch, 0);
    check_eq("every table read timed", table_reads_timed, table_reads);

    if (errors == 0) begin
      $display("PASS tb_i2c (%0d checks)", checks);
      $finish;
    end else begin
      $display("FAIL tb_i2c (%0d of %0d checks failed)", errors, checks);
      $fatal(1, "tb_i2c failed");
    end
  end

  initial begin
    // about five times the length of a passing run
    #100us;
    $display("FAIL tb_i2c time-out");
    $fatal(1, "tb_i2c time-out");
  end

endmodule
