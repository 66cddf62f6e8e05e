// PROGRAM BANKS
// Shared by both benches. Each tile memory holds two banks of BANK_DEPTH words, and BANK
// selects the one the array runs. EGRESS_*, LINK_CFG, CTRL bit 1, the bank program registers
// and, in the trigger variant, the scorer have one copy per bank, reached through HOST_BANK.
// II and the gain table have one copy, so a change of bank in CONFIG writes them again. The
// bench gives bank_case_selected, called whenever the model and the image change to another
// case.

localparam int BANK_FRAMES = 40;  // frames run on each bank in turn

string cfg_path;  // configuration of the case given with +cfg
string net_b_path;  // second case, for bank 1
string cfg_b_path;

// Model, image and expected timing of a case; the block is not touched
task automatic select_case(string net, string cfg);
  int last;
  if (rp_model_load(net) != 0) $fatal(1, "FAIL: model cannot load %s", net);
  last = rp_model_layers() - 1;
  ctrl_signed = rp_model_relu(last, 0) ? 8'h00 : 8'h02;
  read_cfg(cfg);
  sb.configure(cfg_ii, cfg_egress_periods, cfg_egress_step);
  u_fe.ii = cfg_ii;
  bank_case_selected();
  $display("cycle %0d: case %s, II %0d, egress period %0d step %0d, CTRL %h", cycle, cfg, cfg_ii, cfg_egress_periods,
           cfg_egress_step, ctrl_signed);
endtask

function automatic void bank_cases();
  if (!$value$plusargs("net_b=%s", net_b_path)) net_b_path = "dv/tests/cases/local64_late.net";
  if (!$value$plusargs("cfg_b=%s", cfg_b_path)) cfg_b_path = "dv/tests/cases/local64_late.cfg";
endfunction

// Non-zero words of every tile memory, both banks
function automatic int nonzero_words();
  return bank_nonzero(0) + bank_nonzero(1);
endfunction

task automatic check_bank_reads(int expected, string when);
  host_fetch(ADDR_BANK, 1, "BANK");
  sb.check(u_i2c.data_buf[0] == 8'(expected), $sformatf("%s: BANK reads %h, expected %h", when, u_i2c.data_buf[0],
                                                         8'(expected)));
endtask

// STATUS bit 5 against EXPECTED, then cleared
task automatic check_refused(bit expected, string when);
  byte unsigned status;
  host_read_byte(ADDR_STATUS, status);
  sb.check(status[STATUS_REFUSED] == expected, $sformatf("%s: STATUS %b, write refused bit expected %0d", when, status,
                                                         expected));
  if (status[STATUS_REFUSED]) begin
    host_write_byte(ADDR_STATUS_CLR, 8'(1 << STATUS_REFUSED), "STATUS_CLR");
    host_read_byte(ADDR_STATUS, status);
    sb.check(!status[STATUS_REFUSED], $sformatf("%s: STATUS %b after STATUS_CLR", when, status));
  end
endtask

// The banked settings of the selected case into the copies of BANK, II, the gain table and
// BANK over I2C in CONFIG, each read back
task automatic host_write_settings(int bank);
  byte unsigned bytes[$];

  host_write_byte(ADDR_HOST_BANK, 8'(bank), "HOST_BANK");
  bytes = '{8'(cfg_ii), 8'(cfg_egress_periods), 8'(cfg_egress_step)};
  host_write(ADDR_II, bytes, "datapath registers");
  bytes.delete();
  for (int l = 0; l < IN_LINKS; l++) bytes.push_back(8'(cfg_link[l].pair));
  host_write(ADDR_LINK_CFG_FIRST, bytes, "LINK_CFG");
  host_write_byte(ADDR_CTRL, ctrl_signed, "CTRL");
  host_select_bank(bank);
endtask

// II, the gain table and BANK over I2C in CONFIG; the copies of BANK must hold the settings
// of the selected case, whatever was written to the other bank since
task automatic host_select_bank(int bank);
  byte unsigned bytes[$];
  logic [255:0] data;

  bytes = '{8'(cfg_ii)};
  host_write(ADDR_II, bytes, "II");
  for (int k = 0; k < FE_WORDS; k++)
    host_write_mem(MEM_KIND_GAIN, 0, k, 256'(gain_image[k][GAIN_WORD_W-1:0]), GAIN_WORD_W);
  host_write_byte(ADDR_BANK, 8'(bank), "BANK");
  host_write_byte(ADDR_HOST_BANK, 8'(bank), "HOST_BANK");

  host_fetch(ADDR_II, 4, "datapath registers and BANK");
  sb.check(u_i2c.data_buf[0] == cfg_ii && u_i2c.data_buf[1] == cfg_egress_periods &&
           u_i2c.data_buf[2] == cfg_egress_step && u_i2c.data_buf[3] == bank,
           $sformatf("II, EGRESS_PERIODS, EGRESS_STEP, BANK of bank %0d read %0d %0d %0d %0d, expected %0d %0d %0d %0d",
                     bank, u_i2c.data_buf[0], u_i2c.data_buf[1], u_i2c.data_buf[2], u_i2c.data_buf[3], cfg_ii,
                     cfg_egress_periods, cfg_egress_step, bank));
  host_fetch(ADDR_LINK_CFG_FIRST, IN_LINKS, "LINK_CFG");
  for (int l = 0; l < IN_LINKS; l++)
    sb.check(u_i2c.data_buf[l] == 8'(cfg_link[l].pair), $sformatf("LINK_CFG %0d of bank %0d reads %h, expected %h", l,
                                                                   bank, u_i2c.data_buf[l], cfg_link[l].pair));
  host_fetch(ADDR_CTRL, 1, "CTRL");
  sb.check(u_i2c.data_buf[0] == ctrl_signed, $sformatf("CTRL of bank %0d reads %h, expected %h", bank, u_i2c.data_buf[0],
                                                       ctrl_signed));
  host_read_mem(MEM_KIND_GAIN, 0, FE_WORDS - 1, GAIN_WORD_W, data);
  sb.check(data == 256'(gain_image[FE_WORDS-1][GAIN_WORD_W-1:0]), "last gain word reads back different");
  check_refused(0, $sformatf("settings and BANK %0d written in CONFIG", bank));
  active_bank = bank;
  sb.frame_bank = bank;
  $display("cycle %0d: bank %0d selected over I2C", cycle, bank);
endtask

// RUN cleared over I2C with no frame in flight
task automatic host_stop(string what);
  host_write_byte(ADDR_CTRL, ctrl_signed, "CTRL with RUN clear");
  wait_state(SEQ_CONFIG, 4 * cfg_ii + 64, what);
endtask

// RUN set over I2C, traffic three cycles after ARMED
task automatic host_arm();
  host_write_byte(ADDR_CTRL, ctrl_signed | 8'h01, "CTRL with RUN set");
  wait_state(SEQ_ARMED, 64, "arm over I2C");
  sb.arm();
  armed_strobe = cycle + 3;
  u_fe.start_at(armed_strobe);
endtask

// Bank 1 words of one tile written over I2C with MEM_ADDR bit 7 and read back: the first
// non-zero word of each memory in the image of the selected case, in the first tile from FIRST
// on that has both. Bank 0 must keep its words.
task automatic host_bank1_words(int first);
  logic [255:0] data;
  int words = 0;
  int tile = -1;

  for (int n = 0; n < TILES && tile < 0; n++) begin
    int t = (first + n) % TILES;
    bit has_sched = 0;
    bit has_wgt = 0;
    for (int s = 0; s < STEPS; s++) begin
      if (sched_image[t][s] != '0) has_sched = 1;
      if (wgt_image[t][s] != '0) has_wgt = 1;
    end
    if (has_sched && has_wgt) tile = t;
  end
  sb.check(tile >= 0, "no tile of the case has both a schedule and a weight word");
  if (tile < 0) return;

  for (int weight = 0; weight < 2; weight++)
    for (int s = 0; s < STEPS; s++) begin
      logic [MEM_W-1:0] code = weight ? wgt_image[tile][s] : sched_image[tile][s];
      int width = weight ? WGT_DATA_W : SCHED_DATA_W;
      logic [1:0] kind = weight ? MEM_KIND_WGT : MEM_KIND_SCHED;
      logic [MEM_W-1:0] below = bd_read_mem(tile, weight[0], s, 0);
      if (code == '0) continue;
      bd_write_mem(tile, weight[0], s, '0, 1);
      host_write_mem(kind, tile, s, 256'(code) & ((256'(1) << width) - 1), width, 1);
      sb.check(bd_read_mem(tile, weight[0], s, 1) == code,
               $sformatf("tile %0d %s word %0d of bank 1 holds %h after the host write, codeword %h", tile,
                         weight ? "weight" : "schedule", s, bd_read_mem(tile, weight[0], s, 1), code));
      sb.check(bd_read_mem(tile, weight[0], s, 0) == below,
               $sformatf("tile %0d %s word %0d of bank 0 changed by a write to bank 1", tile, weight ? "weight" : "schedule",
                         s));
      host_read_mem(kind, tile, s, width, data, 1);
      sb.check(data == (256'(code) & ((256'(1) << width) - 1)) && !mem_status_seen[MEM_STATUS_CE] &&
               !mem_status_seen[MEM_STATUS_UE],
               $sformatf("tile %0d %s word %0d of bank 1 reads back %h, MEM_STATUS %b", tile, weight ? "weight" : "schedule",
                         s, data, mem_status_seen));
      words++;
      break;
    end
  sb.check(words == 2, $sformatf("tile %0d: %0d words written to bank 1 over I2C, expected 2", tile, words));
  $display("cycle %0d: tile %0d: %0d words of bank 1 written and read over I2C", cycle, tile, words);
endtask
