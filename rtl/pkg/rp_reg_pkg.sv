// Register addresses, field positions and reset values of the host register map.
package rp_reg_pkg;

  // verilator lint_off UNUSEDPARAM
  // Every unit decodes only its own part of the map.

  localparam int REG_ADDR_W = 16;
  localparam int REG_DATA_W = 8;

  typedef logic [REG_ADDR_W-1:0] reg_addr_t;
  typedef logic [REG_DATA_W-1:0] reg_data_t;

  // HOST BUS READ LATENCY
  // Cycles from o_bus_rd of the I2C target to the byte on i_bus_rdata: the register file
  // registers the request, the owner registers its answer, and the register file registers the
  // selected byte. Every owner, and every read source inside the register file, answers with
  // this latency.
  localparam int BUS_RD_LAT = 3;

  // IDENTIFICATION AND CONTROL
  localparam reg_addr_t ADDR_ID = 16'h0000;
  localparam reg_addr_t ADDR_VARIANT = 16'h0001;
  localparam reg_addr_t ADDR_CTRL = 16'h0002;
  localparam reg_addr_t ADDR_STATUS = 16'h0003;
  localparam reg_addr_t ADDR_STATUS_CLR = 16'h0004;
  localparam reg_addr_t ADDR_CMD = 16'h0005;
  localparam reg_addr_t ADDR_HOST_BANK = 16'h0006;

  // DATAPATH CONFIGURATION
  localparam reg_addr_t ADDR_II = 16'h0008;
  localparam reg_addr_t ADDR_EGRESS_PERIODS = 16'h0009;
  localparam reg_addr_t ADDR_EGRESS_STEP = 16'h000A;
  localparam reg_addr_t ADDR_BANK = 16'h000B;

  // SELF-TEST
  localparam reg_addr_t ADDR_SIGNATURE_LO = 16'h000C;
  localparam reg_addr_t ADDR_SIGNATURE_HI = 16'h000D;
  localparam reg_addr_t ADDR_SELFTEST_STATUS = 16'h000E;
  localparam reg_addr_t ADDR_SIGNATURE_SEEN_LO = 16'h0024;
  localparam reg_addr_t ADDR_SIGNATURE_SEEN_HI = 16'h0025;

  // BANK PROGRAM
  localparam reg_addr_t ADDR_PROLOGUE = 16'h0026;
  localparam reg_addr_t ADDR_KERNEL_ID = 16'h0027;
  localparam reg_addr_t ADDR_SOURCE_ID = 16'h0028;

  // SWAP
  localparam reg_addr_t ADDR_SWAP = 16'h0044;
  localparam reg_addr_t ADDR_SWAP_STATUS = 16'h0045;
  localparam reg_addr_t ADDR_SWAP_REFUSED = 16'h0046;
  localparam reg_addr_t ADDR_SWAP_COUNT = 16'h0047;
  localparam reg_addr_t ADDR_FAULT_ADDR = 16'h0048;
  localparam reg_addr_t ADDR_FAULT_WHERE = 16'h0049;

  // COUNTERS
  localparam reg_addr_t ADDR_CNT_FIRST = 16'h0010;
  localparam reg_addr_t ADDR_CNT_LAST = 16'h001F;
  localparam reg_addr_t ADDR_CNT_MISSING = 16'h0010;
  localparam reg_addr_t ADDR_CNT_DROPPED = 16'h0012;
  localparam reg_addr_t ADDR_CNT_TAG_ERRORS = 16'h0014;
  localparam reg_addr_t ADDR_CNT_LOCKSTEP_ERRORS = 16'h0016;
  localparam reg_addr_t ADDR_CNT_CONTROL_UPSETS = 16'h0018;
  localparam reg_addr_t ADDR_CNT_CONFIG_UPSETS = 16'h001A;
  localparam reg_addr_t ADDR_CNT_ECC_CORRECTED = 16'h001C;
  localparam reg_addr_t ADDR_CNT_ECC_UNCORRECTED = 16'h001E;

  localparam int COUNTERS = 8;
  localparam int COUNTER_W = 16;
  localparam int CNT_MISSING = 0;
  localparam int CNT_DROPPED = 1;
  localparam int CNT_TAG_ERRORS = 2;
  localparam int CNT_LOCKSTEP_ERRORS = 3;
  localparam int CNT_CONTROL_UPSETS = 4;
  localparam int CNT_CONFIG_UPSETS = 5;
  localparam int CNT_ECC_CORRECTED = 6;
  localparam int CNT_ECC_UNCORRECTED = 7;

  // MEMORY ACCESS
  localparam reg_addr_t ADDR_MEM_TARGET = 16'h0020;
  localparam reg_addr_t ADDR_MEM_ADDR = 16'h0021;
  localparam reg_addr_t ADDR_MEM_CMD = 16'h0022;
  localparam reg_addr_t ADDR_MEM_STATUS = 16'h0023;
  localparam reg_addr_t ADDR_MEM_DATA_FIRST = 16'h0030;
  localparam reg_addr_t ADDR_MEM_DATA_LAST = 16'h0043;

  localparam int MEM_DATA_BYTES = 20;
  localparam int MEM_DATA_W = MEM_DATA_BYTES * REG_DATA_W;

  // FRAME PATH AND SELF-TEST COUNTERS
  localparam reg_addr_t ADDR_CNT_SELFTEST_PASS = 16'h0050;
  localparam reg_addr_t ADDR_CNT_SELFTEST_FAIL = 16'h0052;
  localparam reg_addr_t ADDR_CNT_DISPLACED = 16'h0054;

  // INPUT LINK SETTINGS (one per input link, in the link order of rp_pkg)
  localparam reg_addr_t ADDR_LINK_CFG_FIRST = 16'h0060;
  localparam reg_addr_t ADDR_LINK_CFG_LAST = 16'h006F;

  // TRIGGER VARIANT (internal register bus)
  localparam reg_addr_t ADDR_VAR_FIRST = 16'h0100;
  localparam reg_addr_t ADDR_VAR_LAST = 16'h01FF;
  localparam reg_addr_t ADDR_SCORE_MEAN_FIRST = 16'h0100;  // 16 bytes, latent order
  localparam reg_addr_t ADDR_SCORE_WEIGHT_FIRST = 16'h0110;  // 16 bytes, latent order
  localparam reg_addr_t ADDR_SCORE_SHIFT = 16'h0120;
  localparam reg_addr_t ADDR_THRESHOLD = 16'h0121;
  localparam reg_addr_t ADDR_PRESCALE = 16'h0122;
  localparam reg_addr_t ADDR_RAW_STATUS = 16'h0123;
  localparam reg_addr_t ADDR_CNT_TRIGGERS = 16'h0130;
  localparam reg_addr_t ADDR_CNT_PASSED = 16'h0132;
  localparam reg_addr_t ADDR_CNT_OVERFLOW = 16'h0134;
  localparam reg_addr_t ADDR_CNT_RAW_CORRECTED = 16'h0136;
  localparam reg_addr_t ADDR_CNT_RAW_UNCORRECTED = 16'h0138;

  // FIELDS
  localparam int CTRL_RUN = 0;
  localparam int CTRL_LATENT_SIGNED = 1;
  localparam int CTRL_W = 2;

  localparam int STATUS_STATE_LSB = 0;
  localparam int STATUS_STATE_W = 3;
  localparam int STATUS_INIT_DONE = 3;
  localparam int STATUS_ALARM = 4;
  localparam int STATUS_REFUSED = 5;
  localparam int STATUS_STUCK = 6;
  localparam int STATUS_SELFTEST_REFUSED = 7;

  localparam int LINK_CFG_PAIR_LSB = 0;
  localparam int LINK_CFG_W = 3;

  localparam int CMD_SOFT_RESET = 0;
  localparam int CMD_SELFTEST = 1;

  localparam int SELFTEST_STATUS_BUSY = 0;
  localparam int SELFTEST_STATUS_DONE = 1;
  localparam int SELFTEST_STATUS_PASS = 2;
  localparam int SELFTEST_STATUS_FAIL = 3;

  localparam int MEM_TARGET_TILE_LSB = 0;
  localparam int MEM_TARGET_TILE_W = 4;
  localparam int MEM_TARGET_KIND_LSB = 4;
  localparam int MEM_TARGET_KIND_W = 2;
  localparam int MEM_TARGET_W = MEM_TARGET_TILE_W + MEM_TARGET_KIND_W;
  localparam logic [MEM_TARGET_KIND_W-1:0] MEM_KIND_SCHED = 2'd0;
  localparam logic [MEM_TARGET_KIND_W-1:0] MEM_KIND_WGT = 2'd1;
  localparam logic [MEM_TARGET_KIND_W-1:0] MEM_KIND_GAIN = 2'd2;
  localparam logic [MEM_TARGET_KIND_W-1:0] MEM_KIND_GOLDEN = 2'd3;

  localparam int MEM_ADDR_FIELD_W = 8;

  localparam int MEM_CMD_WRITE = 0;
  localparam int MEM_CMD_READ = 1;

  localparam int MEM_STATUS_BUSY = 0;
  localparam int MEM_STATUS_DONE = 1;
  localparam int MEM_STATUS_REFUSED = 2;
  localparam int MEM_STATUS_CE = 3;
  localparam int MEM_STATUS_UE = 4;

  localparam int SWAP_REQUEST = 0;
  localparam int SWAP_FAULT_CLR = 1;

  localparam int SWAP_STATUS_PENDING = 0;
  localparam int SWAP_STATUS_IN_PROGRESS = 1;
  localparam int SWAP_STATUS_BANK = 2;
  localparam int SWAP_STATUS_CLEAN = 3;
  localparam int SWAP_STATUS_CANCELLED = 4;
  localparam int SWAP_STATUS_TAKEN = 5;
  localparam int SWAP_STATUS_FAULT = 6;

  localparam int SWAP_REFUSED_NOT_RUN = 0;
  localparam int SWAP_REFUSED_BUSY = 1;
  localparam int SWAP_REFUSED_SOURCE = 2;
  localparam int SWAP_REFUSED_SHORT = 3;
  localparam int SWAP_REFUSED_FIT = 4;
  localparam int SWAP_REFUSED_EARLY = 5;
  localparam int SWAP_REFUSED_NOT_CLEAN = 6;
  localparam int SWAP_REASONS = 7;

  localparam int FAULT_WHERE_TILE_LSB = 0;
  localparam int FAULT_WHERE_MEM = 4;

  localparam int UPLINK_HEADER_BANK = 4;
  localparam int READOUT_HEADER_BANK = 5;

  // Words scrubbed since a host write before its bank is clean: a full pass of both memories
  localparam int CLEAN_PASS = 512;

  // VALUES
  localparam reg_data_t ID_VALUE = 8'h52;
  localparam reg_data_t CTRL_RESET = 8'h00;
  localparam reg_data_t II_RESET = 8'd32;
  localparam reg_data_t EGRESS_PERIODS_RESET = 8'd0;
  localparam reg_data_t EGRESS_STEP_RESET = 8'd0;
  localparam reg_data_t BANK_RESET = 8'd0;
  localparam int EGRESS_STEP_MARGIN = 3;  // EGRESS_STEP at most II-3
  localparam logic [15:0] SIGNATURE_CRC_POLY = 16'h1021;
  localparam logic [15:0] SIGNATURE_CRC_INIT = 16'hFFFF;

  // I2C
  localparam logic [3:0] I2C_ADDR_HIGH = 4'b1010;

  // verilator lint_on UNUSEDPARAM

endpackage
