// I2C master bus-functional model with register-pointer transfers and SCL spike injection.
module rp_i2c_master (
    input  logic i_clk,
    input  logic i_sda,  // wired-AND bus line
    output logic o_scl,
    output logic o_sda   // 0 pulls the line low
);

  localparam int BUF_BYTES = 64;

  // Fastest bus that the target takes (interface specification, I2C access): an SCL low phase
  // of 32 clock cycles and a high phase of 10. Benches that run the bus fast use these.
  localparam int FAST_LOW = 32;
  localparam int FAST_HIGH = 10;

  int half = 20;  // clock cycles of an SCL high phase and of each half of a START or STOP
  int low = FAST_LOW;  // clock cycles of an SCL low phase, with SDA changed half / 2 cycles in
  int spike_len = 0;  // SCL spike of this many cycles in every bit, 0 for none
  bit spike_high = 1'b1;  // spike in the high phase (low pulse) or the low phase
  byte unsigned data_buf[BUF_BYTES];
  bit last_ack;
  bit data_ok;  // every data byte of the last write was acknowledged

  initial begin
    o_scl = 1'b1;
    o_sda = 1'b1;
  end

  bit negedge_drive = 1'b0;  // change the lines at falling clock edges, away from the target's sampling edge

  task automatic fast_bus();
    half = FAST_HIGH;
    low  = FAST_LOW;
  endtask

  task automatic wait_cycles(input int n);
    if (negedge_drive) repeat (n) @(negedge i_clk);
    else repeat (n) @(posedge i_clk);
  endtask

  // BUS CONDITIONS
  task automatic start();
    o_sda = 1'b1;
    wait_cycles(low - half / 2);
    o_scl = 1'b1;
    wait_cycles(half);
    o_sda = 1'b0;
    wait_cycles(half);
    o_scl = 1'b0;
    wait_cycles(half / 2);
  endtask

  task automatic stop();
    o_sda = 1'b0;
    wait_cycles(low - half / 2);
    o_scl = 1'b1;
    wait_cycles(half);
    o_sda = 1'b1;
    wait_cycles(half);
  endtask

  // One SCL period starting and ending with SCL low; the line is sampled mid-high.
  task automatic clock_bit(input bit drive, output bit sampled);
    int low_rest;
    o_sda = drive;
    low_rest = low - half / 2;
    if (spike_len > 0 && !spike_high) begin
      wait_cycles(low_rest / 2);
      o_scl = 1'b1;
      wait_cycles(spike_len);
      o_scl = 1'b0;
      wait_cycles(low_rest - low_rest / 2 - spike_len);
    end else begin
      wait_cycles(low_rest);
    end
    o_scl = 1'b1;
    wait_cycles(half / 2);
    sampled = i_sda;
    if (spike_len > 0 && spike_high) begin
      o_scl = 1'b0;
      wait_cycles(spike_len);
      o_scl = 1'b1;
      wait_cycles(half - half / 2 - spike_len);
    end else begin
      wait_cycles(half - half / 2);
    end
    o_scl = 1'b0;
    wait_cycles(half / 2);
  endtask

  task automatic write_byte(input byte unsigned value, output bit ack);
    bit sampled;
    for (int i = 7; i >= 0; i--) clock_bit(value[i], sampled);
    clock_bit(1'b1, sampled);
    ack = !sampled;
  endtask

  task automatic read_byte(input bit ack, output byte unsigned value);
    bit sampled;
    for (int i = 7; i >= 0; i--) begin
      clock_bit(1'b1, sampled);
      value[i] = sampled;
    end
    clock_bit(!ack, sampled);
  endtask

  // REGISTER TRANSFERS
  // Each returns the acknowledge of the device address in last_ack.
  task automatic write_regs(input logic [6:0] device, input logic [15:0] addr, input int count);
    bit ack;
    bit all_ack;
    start();
    write_byte({device, 1'b0}, ack);
    last_ack = ack;
    data_ok  = 1'b0;
    if (ack) begin
      all_ack = 1'b1;
      write_byte(addr[15:8], ack);
      all_ack &= ack;
      write_byte(addr[7:0], ack);
      all_ack &= ack;
      for (int i = 0; i < count; i++) begin
        write_byte(data_buf[i], ack);
        all_ack &= ack;
      end
      data_ok = all_ack;
    end
    stop();
  endtask

  task automatic read_regs(input logic [6:0] device, input logic [15:0] addr, input int count);
    bit ack;
    start();
    write_byte({device, 1'b0}, ack);
    last_ack = ack;
    if (ack) begin
      write_byte(addr[15:8], ack);
      write_byte(addr[7:0], ack);
      start();
      write_byte({device, 1'b1}, ack);
      last_ack = ack;
      if (ack) begin
        for (int i = 0; i < count; i++) read_byte(i != count - 1, data_buf[i]);
      end
    end
    stop();
  endtask

endmodule
