    // LEAVING CONFIG
    // Every write is followed by a STATUS read, each START_GAP cycles away from the transfers
    // around it. STATUS is built from the state code and bit 3 (memories initialised), because
    // no write here may set a sticky bit.
    localparam int START_GAP = 100;
    localparam int CODE_CONFIG = 1;
    localparam int CODE_ARMED = 2;
    localparam byte unsigned STATUS_INITIALISED = 8'h08;
    longint start_written = -1;  // end of the last write transfer

    function automatic byte unsigned start_status(int code);
      return STATUS_INITIALISED | 8'(code);
    endfunction

    // STATUS against CODE, and the state seen since the last check changed at most once, to CODE
    task automatic start_check(int code, string step);
      byte unsigned status;
      byte unsigned expected = start_status(code);
      int changes = state_trail.size() - 1;

      host_read_byte(ADDR_STATUS, status);
      $display("cycle %0d: %s, written at %0d: STATUS %h, expected %h", cycle, step, start_written, status, expected);
      sb.check(status == expected, $sformatf("cycle %0d: %s, written at %0d: STATUS %h, expected %h", cycle, step,
                                             start_written, status, expected));
      sb.check(changes <= 1 && int'(state_trail[$]) == code,
               $sformatf("cycle %0d: %s: %0d state changes since the last read, ending in %s, expected code %0d", cycle,
                         step, changes, state_trail[$].name(), code));
      state_trail.delete();
      repeat (START_GAP) @(negedge clk);
    endtask

    task automatic start_write(reg_addr_t addr, byte unsigned data[$], int code, string step);
      host_write(addr, data, step);
      start_written = cycle;
      repeat (START_GAP) @(negedge clk);
      start_check(code, step);
    endtask

    task automatic start_write_byte(reg_addr_t addr, byte unsigned value, int code, string step);
      byte unsigned data[$] = '{value};
      start_write(addr, data, code, step);
    endtask

    task automatic start_from_reset(string label);
      apply_reset(4);
      wait_state(SEQ_CONFIG, INIT_LIMIT, $sformatf("%s: end of INIT", label));
      state_trail.delete();
      start_written = -1;
      repeat (START_GAP) @(negedge clk);
      start_check(CODE_CONFIG, $sformatf("%s: after INIT", label));
    endtask

    // The block holds RUN in CONFIG on a bank that does not fit, then a write makes the bank
    // fit. RUN is cleared and set again first, so that a failed step before it does not carry
    // into this part.
    task automatic start_positive(reg_addr_t addr, byte unsigned value, string label, string step);
      start_write_byte(ADDR_CTRL, 8'h00, CODE_CONFIG, $sformatf("%s: RUN cleared", label));
      start_write_byte(ADDR_CTRL, 8'h01, CODE_CONFIG, $sformatf("%s: RUN set on a bank that does not fit", label));
      start_write_byte(addr, value, CODE_ARMED, $sformatf("%s: %s", label, step));
      start_write_byte(ADDR_CTRL, 8'h00, CODE_CONFIG, $sformatf("%s: RUN cleared in ARMED", label));
    endtask

    task automatic test_config_start();
      byte unsigned datapath[$] = '{8'd32, 8'd0, 8'd20};

      // Case 1, II written last
      start_from_reset("case 1");
      start_write(ADDR_II, datapath, CODE_CONFIG, "case 1 step 1: II 32, EGRESS_PERIODS 0, EGRESS_STEP 20");
      start_write_byte(ADDR_PROLOGUE, 8'd4, CODE_CONFIG, "case 1 step 2: PROLOGUE 4");
      start_write_byte(ADDR_II, 8'd16, CODE_CONFIG, "case 1 step 3: II 16");
      start_write_byte(ADDR_CTRL, 8'h01, CODE_CONFIG, "case 1 step 4: CTRL 1, EGRESS_STEP above II-3");
      start_write_byte(ADDR_II, 8'd32, CODE_CONFIG, "case 1 steps 5 and 6: II 32, (4 + 1) * 32 > 128");
      start_positive(ADDR_PROLOGUE, 8'd3, "case 1", "PROLOGUE 3, (3 + 1) * 32 = 128");

      // Case 2, BANK written last
      start_from_reset("case 2");
      start_write_byte(ADDR_II, 8'd22, CODE_CONFIG, "case 2: II 22");
      start_write_byte(ADDR_EGRESS_STEP, 8'd19, CODE_CONFIG, "case 2: bank 0 EGRESS_STEP 19");
      start_write_byte(ADDR_HOST_BANK, 8'd1, CODE_CONFIG, "case 2: HOST_BANK 1");
      start_write_byte(ADDR_EGRESS_PERIODS, 8'd0, CODE_CONFIG, "case 2: bank 1 EGRESS_PERIODS 0");
      start_write_byte(ADDR_EGRESS_STEP, 8'd2, CODE_CONFIG, "case 2: bank 1 EGRESS_STEP 2");
      start_write_byte(ADDR_PROLOGUE, 8'd7, CODE_CONFIG, "case 2: bank 1 PROLOGUE 7");
      start_write_byte(ADDR_HOST_BANK, 8'd0, CODE_CONFIG, "case 2: HOST_BANK 0");
      start_write_byte(ADDR_II, 8'd20, CODE_CONFIG, "case 2: II 20");
      start_write_byte(ADDR_CTRL, 8'h01, CODE_CONFIG, "case 2: CTRL 1, bank 0 EGRESS_STEP above II-3");
      start_write_byte(ADDR_BANK, 8'd1, CODE_CONFIG, "case 2: BANK 1, (7 + 1) * 20 > 128");
      start_positive(ADDR_II, 8'd16, "case 2", "II 16, (7 + 1) * 16 = 128");
    endtask
