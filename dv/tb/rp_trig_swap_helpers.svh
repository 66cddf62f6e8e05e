    // BANK IMAGES OF THE SWAP TESTS
    // Shared by both benches. A bank image is the mapper's format_bank output: the settings of
    // one network and the words of its bank, prologue first.
    logic [MEM_W-1:0] reload_sched[MEM_BANKS][TILES][BANK_DEPTH];
    logic [MEM_W-1:0] reload_wgt[MEM_BANKS][TILES][BANK_DEPTH];
    logic [GAIN_CODE_W-1:0] reload_gain[MEM_BANKS][FE_WORDS];
    link_cfg_t [IN_LINKS-1:0] reload_links[MEM_BANKS];
    int reload_ii[MEM_BANKS];
    int reload_periods[MEM_BANKS];
    int reload_step[MEM_BANKS];
    int reload_prologue[MEM_BANKS];
    int reload_kernel[MEM_BANKS];
    int reload_source[MEM_BANKS];
    logic [7:0] reload_ctrl[MEM_BANKS];  // CTRL bit 1 of each bank
    string reload_net[MEM_BANKS];

    // Slots from which each bank runs, in order
    longint reload_boundary[$];
    int reload_to[$];
    int reload_first_bank;

    function automatic void read_bank_image(string path, int bank);
      int fd;
      string line;
      string key;
      string name;
      int a;
      int b;
      int d;
      logic [MEM_W-1:0] word;
      logic [GAIN_CODE_W-1:0] code;
      int bank_seen = -1;

      foreach (reload_sched[bank][t, s]) begin
        reload_sched[bank][t][s] = '0;
        reload_wgt[bank][t][s] = '0;
      end
      for (int l = 0; l < IN_LINKS; l++) reload_links[bank][l] = '{pair: PAIR_W'(l % PAIRS)};
      reload_ii[bank] = -1;
      reload_periods[bank] = -1;
      reload_step[bank] = -1;
      reload_prologue[bank] = -1;
      reload_kernel[bank] = -1;
      reload_source[bank] = -1;

      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "FAIL: cannot open bank image %s", path);
      while ($fgets(line, fd) > 0) begin
        key = "";
        if ($sscanf(line, "%s", key) != 1 || key.substr(0, 0) == "#") continue;
        if (key == "reg") begin
          if ($sscanf(line, "reg %s %d", name, a) != 2) $fatal(1, "FAIL: bad line in %s: %s", path, line);
          case (name)
            "ii": reload_ii[bank] = a;
            "egress_periods": reload_periods[bank] = a;
            "egress_step": reload_step[bank] = a;
            "prologue": reload_prologue[bank] = a;
            "kernel_id": reload_kernel[bank] = a;
            "source_id": reload_source[bank] = a;
            "latent_signed": ;  // the tests choose each bank's sign view themselves
            "bank": bank_seen = a;
            default: $fatal(1, "FAIL: unknown register %s in %s", name, path);
          endcase
        end else if (key == "link") begin
          if ($sscanf(line, "link %d %d %d", a, b, d) != 3 || a < 0 || a >= IN_LINKS || b < 0 || b >= PAIRS || d != 0)
            $fatal(1, "FAIL: bad line in %s: %s", path, line);
          reload_links[bank][a] = '{pair: PAIR_W'(b)};
        end else if (key == "gain") begin
          if ($sscanf(line, "gain %d %h", a, code) != 2 || a < 0 || a >= FE_WORDS)
            $fatal(1, "FAIL: bad line in %s: %s", path, line);
          reload_gain[bank][a] = code;
        end else if (key == "sched" || key == "wgt") begin
          if ($sscanf(line, "%s %d %d %h", name, a, b, word) != 4 || a < 0 || a >= TILES ||
              b < BANK_DEPTH * bank || b >= BANK_DEPTH * (bank + 1))
            $fatal(1, "FAIL: bad line for bank %0d in %s: %s", bank, path, line);
          if (key == "sched") reload_sched[bank][a][b-BANK_DEPTH*bank] = word;
          else reload_wgt[bank][a][b-BANK_DEPTH*bank] = word;
        end else $fatal(1, "FAIL: unknown key %s in %s", key, path);
      end
      $fclose(fd);
      if (bank_seen != bank || reload_ii[bank] < II_MIN_DEFAULT || reload_periods[bank] < 0 || reload_step[bank] < 0 ||
          reload_prologue[bank] < 0)
        $fatal(1, "FAIL: %s is no complete image of bank %0d", path, bank);
    endfunction

    // Both images and their networks; bank 0 runs first with kernel A, bank 1 holds kernel B
    // with a prologue built from A, and bank 0 names B as its source for the change back
    task automatic reload_images(string net_a, string cfg_a, string net_b, string cfg_b);
      reload_net[0] = net_a;
      reload_net[1] = net_b;
      if (rp_model_load(net_a) != 0) $fatal(1, "FAIL: model cannot load %s", net_a);
      if (reload_model_load(1, net_b) != 0) $fatal(1, "FAIL: model cannot load %s into bank 1", net_b);
      reload_model_select(0);
      read_bank_image(cfg_a, 0);
      read_bank_image(cfg_b, 1);
      sb.check(reload_ii[0] == reload_ii[1], $sformatf("bank images at II %0d and %0d", reload_ii[0], reload_ii[1]));
      sb.check(reload_source[1] == reload_kernel[0] && reload_source[0] == reload_kernel[1],
               $sformatf("bank images: kernels %0d and %0d with sources %0d and %0d", reload_kernel[0], reload_kernel[1],
                         reload_source[0], reload_source[1]));
      foreach (reload_ctrl[b]) reload_ctrl[b] = 8'h00;
      cfg_ii = reload_ii[0];
      cfg_egress_periods = reload_periods[0];
      cfg_egress_step = reload_step[0];
      cfg_link = reload_links[0];
      foreach (gain_image[k]) gain_image[k] = reload_gain[0][k];
      for (int t = 0; t < TILES; t++)
        for (int s = 0; s < STEPS; s++) begin
          sched_image[t][s] = reload_sched[0][t][s];
          wgt_image[t][s] = reload_wgt[0][t][s];
        end
      sb.configure(cfg_ii, cfg_egress_periods, cfg_egress_step);
      u_fe.ii = cfg_ii;
      reload_boundary.delete();
      reload_to.delete();
      reload_first_bank = 0;
      for (int b = 0; b < MEM_BANKS; b++)
        $display("bank %0d: %s, II %0d, egress period %0d step %0d, prologue %0d, kernel %h from %h", b, reload_net[b],
                 reload_ii[b], reload_periods[b], reload_step[b], reload_prologue[b], reload_kernel[b], reload_source[b]);
    endtask

    // Both banks by backdoor, BANK 0 active. Only the gain table of bank 0 is loaded, because the
    // table has one copy.
    task automatic reload_load_banks();
      settle_after_init();
      for (int b = 0; b < MEM_BANKS; b++) begin
        // One tile per cycle, because every write service request is a round of the active region
        // and a whole bank in one time step would exceed the simulator's convergence limit.
        for (int t = 0; t < tile_count; t++) begin
          for (int s = 0; s < BANK_DEPTH; s++) begin
            bd_write_mem(t, 0, s, reload_sched[b][t][s], b);
            bd_write_mem(t, 1, s, reload_wgt[b][t][s], b);
          end
          @(negedge clk);
        end
        bd_write_datapath(reload_ii[b], reload_periods[b], reload_step[b], b);
        bd_write_links(reload_links[b], b);
        bd_write_bank_program(b, reload_prologue[b], reload_kernel[b], reload_source[b]);
        bd_write_ctrl(reload_ctrl[b], b);
        reload_model_egress(b, reload_periods[b], reload_step[b]);
      end
      for (int k = 0; k < FE_WORDS; k++) bd_write_gain(k, reload_gain[0][k]);
      ctrl_signed = reload_ctrl[0];
      active_bank = 0;
      @(negedge clk);
    endtask

    // Bank that runs the frame of the slot at cycle STROBE
    function automatic int bank_of_slot(longint strobe);
      int bank = reload_first_bank;
      foreach (reload_boundary[i]) if (strobe >= reload_boundary[i]) bank = reload_to[i];
      return bank;
    endfunction

    // SWAP REGISTERS
    task automatic reload_read_swap(output byte unsigned status, output byte unsigned refused, output byte unsigned count);
      host_fetch(ADDR_SWAP_STATUS, 3, "SWAP_STATUS, SWAP_REFUSED and SWAP_COUNT");
      status = u_i2c.data_buf[0];
      refused = u_i2c.data_buf[1];
      count = u_i2c.data_buf[2];
    endtask

    task automatic check_swap_status(byte unsigned expected, byte unsigned care, string what);
      byte unsigned status;
      byte unsigned refused;
      byte unsigned count;
      reload_read_swap(status, refused, count);
      sb.check((status & care) == (expected & care), $sformatf("%s: SWAP_STATUS %b, expected %b under mask %b", what,
                                                               status, expected, care));
    endtask

    // Shadow bank clean within one full pass of maintenance slots, counted generously: every slot
    // is II cycles apart in RUN and 32 cycles apart when stopped
    task automatic reload_wait_clean(string what);
      byte unsigned status;
      byte unsigned refused;
      byte unsigned count;
      longint limit = cycle + longint'(2 * CLEAN_PASS + 16) * (cfg_ii > 32 ? cfg_ii : 32);
      reload_read_swap(status, refused, count);
      while (!status[SWAP_STATUS_CLEAN] && cycle < limit) begin
        repeat (1024) @(negedge clk);
        reload_read_swap(status, refused, count);
      end
      sb.check(status[SWAP_STATUS_CLEAN], $sformatf("%s: shadow bank not clean after %0d cycles, SWAP_STATUS %b", what,
                                                    limit, status));
      $display("cycle %0d: %s: shadow bank clean", cycle, what);
    endtask

    // SWAP bit 0 written over I2C, with S found at the pins as for CMD. Returns at least three
    // cycles before S, with the transfer still running.
    task automatic reload_request(output longint acted);
      wait (!i2c_request);
      command_cycle = -1;
      fork
        host_write_byte(ADDR_SWAP, 8'(1 << SWAP_REQUEST), "SWAP");
      join_none
      wait (i2c_request);
      while (command_cycle < 0 && i2c_request) @(negedge clk);
      sb.check(command_cycle > cycle + 2, $sformatf("SWAP write: S at %0d, found at %0d", command_cycle, cycle));
      acted = command_cycle;
    endtask

    // Cycles from the start of a one-byte write to its S, from a write of HOST_BANK with its value
    task automatic one_byte_duration(output int duration);
      byte unsigned value;
      longint started;
      host_read_byte(ADDR_HOST_BANK, value);
      @(negedge clk);
      started = cycle;
      command_cycle = -1;
      host_write_byte(ADDR_HOST_BANK, value, "HOST_BANK");
      duration = int'(command_cycle - started);
      sb.check(command_cycle > started, $sformatf("one-byte write timing %0d", duration));
    endtask

    // A swap request whose S falls in the middle of the period before slot BOUNDARY, which is then
    // the boundary; the new bank is booked from there
    task automatic reload_at_slot(int boundary, int duration, int to_bank);
      longint aim = slot(boundary) - cfg_ii / 2;
      longint acted;
      longint taken;
      wait_until(aim - duration);
      reload_request(acted);
      taken = armed_strobe;
      while (taken < acted) taken += cfg_ii;
      sb.check(taken == slot(boundary), $sformatf("swap request in S %0d, aimed at %0d: boundary slot %0d, expected %0d",
                                                   acted, aim, taken, slot(boundary)));
      reload_boundary.push_back(taken);
      reload_to.push_back(to_bank);
      wait (!i2c_request);
      $display("cycle %0d: swap request acts in S %0d, boundary slot %0d (period %0d) into bank %0d", cycle, acted, taken,
               (taken - armed_strobe) / cfg_ii, to_bank);
    endtask
