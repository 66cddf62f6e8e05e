  // CODEWORDS
  // Extended Hamming code of the specification, for the words the testbench rebuilds
  function automatic logic [255:0] secded_encode(logic [255:0] data, int width);
    logic [255:0] word = '0;
    logic [8:0] check = '0;
    int r = 1;
    int position = 3;
    while ((1 << r) < width + r + 1) r++;
    for (int i = 0; i < width; i++) begin
      while ((position & (position - 1)) == 0) position++;
      for (int j = 0; j < r; j++) if (position[j]) check[j] ^= data[i];
      position++;
    end
    for (int i = 0; i < width; i++) check[r] ^= data[i];
    for (int j = 0; j < r; j++) check[r] ^= check[j];
    for (int i = 0; i < width; i++) word[i] = data[i];
    for (int j = 0; j <= r; j++) word[width+j] = check[j];
    return word;
  endfunction

  // CONFIGURATION FILE
  function automatic void read_cfg(string path);
    int fd;
    string line;
    string key;
    string name;
    int a;
    int b;
    int d;
    logic [MEM_W-1:0] word;
    logic [GAIN_CODE_W-1:0] code;

    foreach (sched_image[t, s]) begin
      sched_image[t][s] = '0;
      wgt_image[t][s] = '0;
    end
    foreach (gain_image[k]) gain_image[k] = '0;
    cfg_ii = -1;
    cfg_egress_periods = -1;
    cfg_egress_step = -1;
    for (int l = 0; l < IN_LINKS; l++) cfg_link[l] = '{pair: PAIR_W'(l % PAIRS)};

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "FAIL: cannot open configuration %s", path);
    while ($fgets(line, fd) > 0) begin
      key = "";
      if ($sscanf(line, "%s", key) != 1 || key.substr(0, 0) == "#") continue;
      if (key == "reg") begin
        void'($sscanf(line, "reg %s %d", name, a));
        if (name == "ii") cfg_ii = a;
        else if (name == "egress_periods") cfg_egress_periods = a;
        else if (name == "egress_step") cfg_egress_step = a;
        else $fatal(1, "FAIL: unknown register %s in %s", name, path);
      end else if (key == "link") begin
        if ($sscanf(line, "link %d %d %d", a, b, d) != 3 || a < 0 || a >= IN_LINKS || b < 0 || b >= PAIRS ||
            d != 0)
          $fatal(1, "FAIL: bad line in %s: %s", path, line);
        cfg_link[a] = '{pair: PAIR_W'(b)};
      end else if (key == "gain") begin
        if ($sscanf(line, "gain %d %h", a, code) != 2 || a >= FE_WORDS) $fatal(1, "FAIL: bad line in %s: %s", path, line);
        gain_image[a] = code;
      end else if (key == "sched" || key == "wgt") begin
        if ($sscanf(line, "%s %d %d %h", name, a, b, word) != 4 || a >= TILES || b >= STEPS)
          $fatal(1, "FAIL: bad line in %s: %s", path, line);
        if (key == "sched") sched_image[a][b] = word;
        else wgt_image[a][b] = word;
      end else $fatal(1, "FAIL: unknown key %s in %s", key, path);
    end
    $fclose(fd);
    if (cfg_ii < II_MIN_DEFAULT || cfg_ii > II_MAX || cfg_egress_periods < 0 || cfg_egress_step < 0)
      $fatal(1, "FAIL: %s lacks ii, egress_periods or egress_step", path);
  endfunction

  // SEQUENCING HELPERS
  task automatic wait_state(seq_state_e target, int limit, string what);
    int waited = 0;
    @(negedge clk);
    while (bd_state() != target && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    sb.check(bd_state() == target, $sformatf("%s: state %0d after %0d cycles, expected %s", what, bd_state(), waited,
                                             target.name()));
    if (bd_state() != target) finish_test();
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 0;
    active_bank = 0;
    repeat (cycles) @(negedge clk);
    rst_n = 1;
  endtask

  // The image of the case into BANK of every tile memory, step s at word BANK_DEPTH * BANK + s
  task automatic load_tiles(int bank);
    for (int t = 0; t < tile_count; t++)
      for (int s = 0; s < STEPS; s++) begin
        bd_write_mem(t, 0, s, sched_image[t][s], bank);
        bd_write_mem(t, 1, s, wgt_image[t][s], bank);
      end
  endtask

  // Tile words of BANK against the image of the case, every word past the image being zero
  function automatic int tiles_differ(int bank);
    int bad = 0;
    for (int t = 0; t < tile_count; t++)
      for (int s = 0; s < BANK_DEPTH; s++) begin
        if (bd_read_mem(t, 0, s, bank) != (s < STEPS ? sched_image[t][s] : '0)) bad++;
        if (bd_read_mem(t, 1, s, bank) != (s < STEPS ? wgt_image[t][s] : '0)) bad++;
      end
    return bad;
  endfunction

  // Non-zero tile words of BANK
  function automatic int bank_nonzero(int bank);
    int count = 0;
    for (int t = 0; t < tile_count; t++)
      for (int s = 0; s < BANK_DEPTH; s++) begin
        if (bd_read_mem(t, 0, s, bank) != '0) count++;
        if (bd_read_mem(t, 1, s, bank) != '0) count++;
      end
    return count;
  endfunction

  // Word ADDR of a tile memory with only the case loaded into bank 0: its image, or zero
  function automatic logic [MEM_W-1:0] image_word(int tile, bit weight, int addr);
    if (addr >= STEPS) return '0;
    return weight ? wgt_image[tile][addr] : sched_image[tile][addr];
  endfunction

  // Word ADDR of a tile memory is executed in the active bank
  function automatic bit executed_word(int addr);
    return addr >= BANK_DEPTH * active_bank && addr - BANK_DEPTH * active_bank < cfg_ii - 1;
  endfunction

  task automatic settle_after_init();
    @(negedge clk);
    while (init_end >= 0 && cycle < init_end + INIT_SETTLE) @(negedge clk);
  endtask

  // Loads the tiles into BANK (the bank is not selected here) and every setting by backdoor
  task automatic load_configuration(int bank = 0);
    settle_after_init();
    load_tiles(bank);
    for (int k = 0; k < FE_WORDS; k++) bd_write_gain(k, gain_image[k]);
    bd_write_datapath(cfg_ii, cfg_egress_periods, cfg_egress_step);
    bd_write_links(cfg_link);
    bd_write_ctrl(ctrl_signed);
    @(negedge clk);
  endtask

  // Sets RUN and starts traffic three cycles after ARMED is reached
  task automatic arm();
    @(negedge clk);
    bd_write_ctrl(ctrl_signed | 8'h01);
    wait_state(SEQ_ARMED, 16, "arm");
    sb.arm();
    armed_strobe = cycle + 3;
    u_fe.start_at(armed_strobe);
  endtask

  function automatic longint slot(int period);
    return armed_strobe + longint'(period) * cfg_ii;
  endfunction

  function automatic longint exec_cycle(int period, int step);
    return slot(period) + START_LAT + step;
  endfunction

  function automatic logic [MEM_W-1:0] bit_flips(int count, int width);
    logic [MEM_W-1:0] flips = '0;
    while ($countones(flips) < count) flips[$urandom % width] = 1;
    return flips;
  endfunction

  // First cycle from FROM at least SAFE_DISTANCE away from every AVOID cycle, modulo II
  function automatic longint safe_cycle(longint from, longint avoid[$]);
    for (longint c = from; c < from + cfg_ii; c++) begin
      bit ok = 1;
      foreach (avoid[i]) begin
        longint d = ((c - avoid[i]) % cfg_ii + cfg_ii) % cfg_ii;
        if (d < SAFE_DISTANCE || d > cfg_ii - SAFE_DISTANCE) ok = 0;
      end
      if (ok) return c;
    end
    $fatal(1, "FAIL: no safe cycle in period from %0d", from);
    return from;
  endfunction

  task automatic wait_until(longint target);
    @(negedge clk);
    while (cycle < target) @(negedge clk);
  endtask
