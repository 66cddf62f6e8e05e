  task automatic host_transfer(bit read, reg_addr_t addr, int count);
    wait (!i2c_request);
    i2c_read = read;
    i2c_addr = addr;
    i2c_count = count;
    i2c_request = 1;
    wait (!i2c_request);
  endtask

  // Model of MEM_DATA, kept by host_write and host_read_mem. Resets and read commands of other
  // tasks are not followed, so a test that compares it clears it after reset and reads words
  // through host_read_mem only.
  byte unsigned staging[MEM_DATA_BYTES];

  task automatic host_write(reg_addr_t addr, byte unsigned data[$], string what);
    foreach (data[i]) u_i2c.data_buf[i] = data[i];
    host_transfer(0, addr, data.size());
    sb.check(u_i2c.last_ack && u_i2c.data_ok, $sformatf("I2C write of %s at %h not acknowledged", what, addr));
    foreach (data[i])
      if (int'(addr) + i >= ADDR_MEM_DATA_FIRST && int'(addr) + i <= ADDR_MEM_DATA_LAST)
        staging[int'(addr) + i - int'(ADDR_MEM_DATA_FIRST)] = data[i];
  endtask

  task automatic host_read(reg_addr_t addr, int count, output byte unsigned data[$]);
    data.delete();
    host_transfer(1, addr, count);
    sb.check(u_i2c.last_ack, $sformatf("I2C read at %h not acknowledged", addr));
    for (int i = 0; i < count; i++) data.push_back(u_i2c.data_buf[i]);
  endtask

  // Bytes land in u_i2c.data_buf
  task automatic host_fetch(reg_addr_t addr, int count, string what);
    foreach (u_i2c.data_buf[i]) u_i2c.data_buf[i] = 8'hxx;
    host_transfer(1, addr, count);
    sb.check(u_i2c.last_ack, $sformatf("I2C read of %s at %h not acknowledged", what, addr));
  endtask

  task automatic host_write_byte(reg_addr_t addr, byte unsigned value, string what);
    byte unsigned data[$];
    data.push_back(value);
    host_write(addr, data, what);
  endtask

  // 16-bit value at byte INDEX of the last host_fetch, low byte first
  function automatic int read_word(int index);
    return int'({u_i2c.data_buf[index+1], u_i2c.data_buf[index]});
  endfunction

  task automatic host_read_byte(reg_addr_t addr, output byte unsigned value);
    byte unsigned data[$];
    host_read(addr, 1, data);
    value = data[0];
  endtask

  // Low byte first, in one transfer
  task automatic host_read_counter(reg_addr_t addr, output int value);
    byte unsigned data[$];
    host_read(addr, 2, data);
    value = {data[1], data[0]};
  endtask

  // MEM_ADDR of word ADDR of BANK: for a tile memory bit 7 is the bank, the tables take ADDR alone
  function automatic logic [7:0] mem_addr_byte(logic [1:0] kind, int addr, int bank);
    if (kind == MEM_KIND_SCHED || kind == MEM_KIND_WGT) return 8'(bd_word(bank, addr));
    return 8'(addr);
  endfunction

  byte unsigned mem_status_seen;  // MEM_STATUS after the last host_read_mem

  // Writes one memory word through the staging bytes and checks MEM_STATUS
  task automatic host_write_mem(logic [1:0] kind, int tile, int addr, logic [255:0] data, int width, int bank = 0);
    byte unsigned bytes[$];
    byte unsigned status;
    for (int k = 0; k < (width + 7) / 8; k++) bytes.push_back(data[8*k+:8]);
    host_write(ADDR_MEM_DATA_FIRST, bytes, "staging bytes");
    bytes.delete();
    bytes.push_back({kind, 4'(tile)});
    bytes.push_back(mem_addr_byte(kind, addr, bank));
    bytes.push_back(8'(1 << MEM_CMD_WRITE));
    host_write(ADDR_MEM_TARGET, bytes, "memory command");
    host_read_byte(ADDR_MEM_STATUS, status);
    sb.check(status[MEM_STATUS_DONE] && !status[MEM_STATUS_REFUSED] && !status[MEM_STATUS_BUSY],
             $sformatf("memory write kind %0d tile %0d word %0d: MEM_STATUS %b", kind, tile, addr, status));
  endtask

  task automatic host_read_mem(logic [1:0] kind, int tile, int addr, int width, output logic [255:0] data,
                               input int bank = 0);
    byte unsigned bytes[$];
    byte unsigned status;
    bytes.push_back({kind, 4'(tile)});
    bytes.push_back(mem_addr_byte(kind, addr, bank));
    bytes.push_back(8'(1 << MEM_CMD_READ));
    host_write(ADDR_MEM_TARGET, bytes, "memory read command");
    host_read_byte(ADDR_MEM_STATUS, status);
    sb.check(status[MEM_STATUS_DONE] && !status[MEM_STATUS_REFUSED],
             $sformatf("memory read kind %0d tile %0d word %0d: MEM_STATUS %b", kind, tile, addr, status));
    mem_status_seen = status;
    host_read(ADDR_MEM_DATA_FIRST, MEM_DATA_BYTES, bytes);
    data = '0;
    foreach (bytes[k]) data[8*k+:8] = bytes[k];

    // Completed read, zero-extended; the caller checks the word itself
    if (status[MEM_STATUS_DONE]) begin
      logic [255:0] loaded = data & ((256'(1) << width) - 1);
      foreach (staging[k]) staging[k] = loaded[8*k+:8];
    end
  endtask

  // MEM_DATA over I2C against the model
  task automatic check_staging(string when);
    byte unsigned bytes[$];
    logic [MEM_DATA_W-1:0] seen;
    logic [MEM_DATA_W-1:0] expected;

    host_read(ADDR_MEM_DATA_FIRST, MEM_DATA_BYTES, bytes);
    foreach (bytes[k]) seen[8*k+:8] = bytes[k];
    foreach (staging[k]) expected[8*k+:8] = staging[k];
    sb.check(seen == expected, $sformatf("cycle %0d: MEM_DATA %s reads %h, expected %h", cycle, when, seen, expected));
  endtask

  // Writes a CMD bit and returns S at least three cycles before it comes
  task automatic command(int cmd_bit, output longint acted);
    wait (!i2c_request);
    command_cycle = -1;
    fork
      host_write_byte(ADDR_CMD, 8'(1 << cmd_bit), "CMD");
    join_none
    wait (i2c_request);
    while (command_cycle < 0 && i2c_request) @(negedge clk);
    sb.check(command_cycle > cycle + 2, $sformatf("CMD write: S at %0d, found at %0d", command_cycle, cycle));
    acted = command_cycle;
  endtask

  // GOLDEN FRAME
  task automatic load_golden(output int cells[CELLS]);
    logic [GOLDEN_DATA_W-1:0] word;
    foreach (cells[i]) cells[i] = $urandom_range(0, MAX_CELL);
    for (int k = 0; k < FE_WORDS; k++) begin
      for (int j = 0; j < FE_CELLS; j++) word[CELL_W*j+:CELL_W] = CELL_W'(cells[FE_CELLS*k+j]);
      host_write_mem(MEM_KIND_GOLDEN, 0, k, 256'(word), GOLDEN_DATA_W);
    end
  endtask

  task automatic write_signature(logic [15:0] value);
    byte unsigned bytes[$];
    bytes = '{value[7:0], value[15:8]};
    host_write(ADDR_SIGNATURE_LO, bytes, "SIGNATURE");
  endtask

  // SELFTEST_STATUS done and not busy, with the expected result
  task automatic check_selftest_status(bit expect_pass, string prefix);
    byte unsigned status;

    host_read_byte(ADDR_SELFTEST_STATUS, status);
    sb.check(status[SELFTEST_STATUS_DONE] && !status[SELFTEST_STATUS_BUSY] && status[SELFTEST_STATUS_PASS] == expect_pass &&
             status[SELFTEST_STATUS_FAIL] == !expect_pass,
             $sformatf("%sSELFTEST_STATUS %b, expected done and %s", prefix, status, expect_pass ? "pass" : "fail"));
  endtask

  // Starts a self-test in RUN and waits for its packet
  task automatic run_selftest(int cells[CELLS], bit expect_pass, logic [15:0] expected);
    longint issued;
    longint limit;
    int value;

    command(CMD_SELFTEST, issued);
    sb.expect_golden(cells, issued, issued + cfg_ii - 1);
    wait (!i2c_request);
    limit = cycle + sb.timeout + 4 * cfg_ii;
    while (sb.golden_armed && cycle < limit) @(negedge clk);
    sb.check(!sb.golden_armed, $sformatf("no self-test packet within %0d cycles of the command", limit - issued));
    repeat (cfg_ii) @(negedge clk);

    check_selftest_status(expect_pass, "");
    host_read_counter(ADDR_SIGNATURE_SEEN_LO, value);
    sb.check(value == expected, $sformatf("SIGNATURE_SEEN %h, model %h", value, expected));
  endtask

  // Two self-tests at full frame rate, one passing and one failing, with front-end traffic
  task automatic run_selftest_pair(int cells[CELLS], logic [15:0] signature);
    bit traffic_stop = 0;
    fork
      while (!traffic_stop) u_fe.run(1);
      begin
        wait_until(slot(10));
        run_selftest(cells, 1, signature);
        write_signature(~signature);
        run_selftest(cells, 0, signature);
        traffic_stop = 1;
      end
    join
  endtask

  // Counters after run_selftest_pair: each golden frame displaced one front-end frame
  task automatic check_selftest_pair_counters();
    int value;
    sb.check(sb.golden_packets == 2, $sformatf("%0d self-test outputs, expected 2", sb.golden_packets));
    host_read_counter(ADDR_CNT_SELFTEST_PASS, value);
    sb.check(value == 1, $sformatf("SELFTEST_PASS %0d, expected 1", value));
    host_read_counter(ADDR_CNT_SELFTEST_FAIL, value);
    sb.check(value == 1, $sformatf("SELFTEST_FAIL %0d, expected 1", value));
    host_read_counter(ADDR_CNT_DISPLACED, value);
    sb.check(value == 2, $sformatf("DISPLACED %0d, expected 2", value));
  endtask
