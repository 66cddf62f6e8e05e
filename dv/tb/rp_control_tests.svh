// CONTROL AND RESPONSE FLOP UPSETS
// Flops are found by name in the generated flop list, so these tests follow a regenerated list
// without an edit here.
localparam int CONTROL_UPSET_PERIODS = 2;  // frame periods between two upsets in traffic
localparam int RESPONSE_TILE = 5;
localparam int RESPONSE_OTHER_TILE = 10;

// FLOP SELECTION
function automatic bit name_has(string name, string part);
  for (int i = 0; i + part.len() <= name.len(); i++) if (name.substr(i, i + part.len() - 1) == part) return 1;
  return 0;
endfunction

function automatic bit name_starts(string name, string prefix);
  return name.len() >= prefix.len() && name.substr(0, prefix.len() - 1) == prefix;
endfunction

function automatic string tile_mem_prefix(int tile);
  return $sformatf("u_core.u_array.g_row[%0d].g_col[%0d].u_tile.u_mem.", tile / COLS, tile % COLS);
endfunction

// Every flop of the reset synchronizer, which sits in the top outside the core
function automatic void reset_sync_flops(ref int found[$]);
  found.delete();
  for (int i = 0; i < FLOP_REGS; i++) if (name_starts(flop_name[i], "u_rst")) found.push_back(i);
endfunction

// Done and refused response flops of two tiles and of the array, as single flops or as the
// copies of a response register u_resp
function automatic void response_flops(ref int found[$]);
  found.delete();
  for (int i = 0; i < FLOP_REGS; i++) begin
    string name = flop_name[i];
    bit in_tile = name_starts(name, tile_mem_prefix(RESPONSE_TILE)) || name_starts(name, tile_mem_prefix(RESPONSE_OTHER_TILE));
    bit in_array = name_starts(name, "u_core.u_array.") && !name_has(name, ".g_row[");
    bit response = name_has(name, "done") || name_has(name, "refused") || name_has(name, ".u_resp.");
    if ((in_tile || in_array) && response) found.push_back(i);
  end
endfunction

// Inverts one bit between two edges, as the campaign does
task automatic flip_flop(int index, int bit_sel);
  flop_force(index, bit_sel);
  #1;
  flop_release(index);
endtask

// CONFIGURATION REGISTERS
`define RP_CTL_COPIES_HOLD(register, value) \
  (`RP_BD_CFG.register.copy0_r == value && `RP_BD_CFG.register.copy1_r == value && \
   `RP_BD_CFG.register.copy2_r == value)

// All three copies of every core configuration register against the values given
function automatic void check_core_config(logic [7:0] ctrl, int ii, int egress_periods, int egress_step,
                                          link_cfg_t [IN_LINKS-1:0] links, string when);
  sb.check(`RP_CTL_COPIES_HOLD(u_ctrl, ctrl[CTRL_W-1:0]), $sformatf("%s: CTRL copies %h %h %h, expected %h", when,
           `RP_BD_CFG.u_ctrl.copy0_r, `RP_BD_CFG.u_ctrl.copy1_r, `RP_BD_CFG.u_ctrl.copy2_r, ctrl[CTRL_W-1:0]));
  sb.check(`RP_CTL_COPIES_HOLD(u_ii, ii) && `RP_CTL_COPIES_HOLD(u_egress_periods, egress_periods) &&
           `RP_CTL_COPIES_HOLD(u_egress_step, egress_step),
           $sformatf("%s: II, EGRESS_PERIODS, EGRESS_STEP copies differ from %0d, %0d, %0d", when, ii, egress_periods,
                     egress_step));
  sb.check(`RP_CTL_COPIES_HOLD(u_link_cfg, links), $sformatf("%s: LINK_CFG copies differ from the loaded links", when));
endfunction

function automatic link_cfg_t [IN_LINKS-1:0] reset_links();
  link_cfg_t [IN_LINKS-1:0] links;
  for (int l = 0; l < IN_LINKS; l++) links[l] = '{pair: PAIR_W'(l % PAIRS)};
  return links;
endfunction

// The same registers read over I2C
task automatic read_back_core_config(logic [7:0] ctrl, string when);
  host_fetch(ADDR_CTRL, 1, "CTRL");
  sb.check(u_i2c.data_buf[0] == ctrl, $sformatf("%s: CTRL reads %h, expected %h", when, u_i2c.data_buf[0], ctrl));
  host_fetch(ADDR_II, 3, "datapath registers");
  sb.check(u_i2c.data_buf[0] == cfg_ii && u_i2c.data_buf[1] == cfg_egress_periods && u_i2c.data_buf[2] == cfg_egress_step,
           $sformatf("%s: II, EGRESS_PERIODS, EGRESS_STEP read %0d, %0d, %0d", when, u_i2c.data_buf[0],
                     u_i2c.data_buf[1], u_i2c.data_buf[2]));
  host_fetch(ADDR_LINK_CFG_FIRST, IN_LINKS, "LINK_CFG");
  for (int l = 0; l < IN_LINKS; l++)
    sb.check(u_i2c.data_buf[l] == 8'(cfg_link[l].pair), $sformatf("%s: LINK_CFG %0d reads %h, expected %h", when, l,
                                                                   u_i2c.data_buf[l], cfg_link[l].pair));
endtask

// RESET SYNCHRONIZER UPSETS
// One upset per flop bit, each at a random cycle of its own frame period while frames run.
// The synchronizer is not a triplicated register, so an assertion that compares its chains
// would fire on purpose, and assertions are off for the two cycles after each upset.
task automatic upset_reset_sync(int flops[$], int first_period, output int upsets);
  int period = first_period;
  upsets = 0;
  foreach (flops[i])
    for (int b = 0; b < flop_width[flops[i]]; b++) begin
      wait_until(slot(period) + $urandom_range(1, cfg_ii - 2));
      $display("cycle %0d: upset %s bit %0d in state %0d", cycle, flop_name[flops[i]], b, bd_state());
      $assertoff;
      flip_flop(flops[i], b);
      repeat (2) @(negedge clk);
      $asserton;
      upsets++;
      period += CONTROL_UPSET_PERIODS;
    end
endtask

function automatic int reset_sync_frames(int flops[$]);
  int bits = 0;
  foreach (flops[i]) bits += flop_width[flops[i]];
  return 8 + CONTROL_UPSET_PERIODS * bits + 8;
endfunction

// Hard reset at a negedge: the synchronizer clears at the next edge and the block resets at the
// edge after it
task automatic hard_reset_timing(string when);
  rst_n = 0;
  @(negedge clk);
  sb.check(bd_state() == SEQ_RUN, $sformatf("%s: state %0d one edge after reset asserted, expected RUN", when,
                                            bd_state()));
  @(negedge clk);
  sb.check(bd_state() == SEQ_INIT, $sformatf("%s: state %0d two edges after reset asserted, expected INIT", when,
                                             bd_state()));
  check_core_config(8'(CTRL_RESET), II_RESET, 0, 0, reset_links(), {when, ", block in reset"});
endtask

// TIMED REGISTER WRITE
// One-byte write whose cycle S is returned as soon as the bus shows it, as for CMD
task automatic timed_write(reg_addr_t addr, byte unsigned value, output longint acted);
  command_cycle = -1;
  fork
    host_write_byte(addr, value, $sformatf("register %h", addr));
  join_none
  wait (i2c_request);
  while (command_cycle < 0 && i2c_request) @(negedge clk);
  sb.check(command_cycle > cycle + 2, $sformatf("write of %h: S at %0d, found at %0d", addr, command_cycle, cycle));
  acted = command_cycle;
endtask
