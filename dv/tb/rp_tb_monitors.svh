  localparam int MAX_CELL = (1 << CELL_W) - 1;
  localparam int GOLDEN_DATA_W = FE_W;
  localparam logic [6:0] I2C_DEVICE = {I2C_ADDR_HIGH, 3'd0};

  // HOST ACCESS OVER I2C
  // Transfers run in this one process, so the bus-functional model is built once
  bit i2c_request;
  bit i2c_read;
  reg_addr_t i2c_addr;
  int i2c_count;

  initial begin
    i2c_request = 0;
    forever begin
      wait (i2c_request);
      if (i2c_read) u_i2c.read_regs(I2C_DEVICE, i2c_addr, i2c_count);
      else u_i2c.write_regs(I2C_DEVICE, i2c_addr, i2c_count);
      i2c_request = 0;
    end
  end

  // COMMAND TIMING AT THE I2C PINS
  // The command of a one-byte write acts in cycle S, ten cycles after the first edge that
  // samples SCL low at the end of the eighth data bit, which is the 35th SCL high phase of
  // the transfer (interface specification, I2C access and Soft reset). This needs the master
  // to change its lines at falling edges.
  // Every later data byte ends nine SCL high phases after the one before, and byte_cycles
  // keeps the S of each data byte of the last write in the same way.
  localparam int CMD_SCL_HIGHS = 35;
  localparam int CMD_ACT_EDGES = 10;
  localparam int BYTE_SCL_HIGHS = 9;
  logic scl_seen;
  logic sda_seen;
  int scl_highs = -1;
  longint command_cycle = -1;  // S of the last one-byte write
  longint byte_cycles[$];  // S of each data byte since the last START

  always @(posedge clk) begin
    if (scl === 1'b1 && scl_seen === 1'b1 && sda_seen === 1'b1 && sda_line === 1'b0) begin
      scl_highs = 0;
      byte_cycles.delete();
    end else if (scl_highs >= 0 && scl === 1'b1 && scl_seen === 1'b0) scl_highs++;
    else if (scl_highs >= CMD_SCL_HIGHS && (scl_highs - CMD_SCL_HIGHS) % BYTE_SCL_HIGHS == 0 && scl === 1'b0 &&
             scl_seen === 1'b1) begin
      if (scl_highs == CMD_SCL_HIGHS) command_cycle = cycle + 1 + CMD_ACT_EDGES;
      byte_cycles.push_back(cycle + 1 + CMD_ACT_EDGES);
    end
    scl_seen = scl;
    sda_seen = sda_line;
  end

  // ASSERTION WINDOW
  // The campaigns switch the design's assertions off after an upset, and they come back here
  longint assertions_back = -1;

  always @(negedge clk)
    if (cycle == assertions_back || (cycle == bd_quiet_until && cycle >= assertions_back)) $asserton;
