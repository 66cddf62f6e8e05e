`include "rp_control_tests.svh"

// RESET SYNCHRONIZER UPSETS
task automatic test_reset_sync_upset();
  int flops[$];
  int upsets;
  int frames;
  byte unsigned scorer[SCORER_BYTES];

  reset_sync_flops(flops);
  sb.check(flops.size() > 0, "no reset synchronizer flop in the flop list");
  if (flops.size() == 0) finish_test();
  frames = reset_sync_frames(flops);

  apply_reset(4);
  wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT");
  load_configuration();
  set_scorer(1, 60, ctrl_signed[CTRL_LATENT_SIGNED]);
  for (int i = 0; i < SCORER_BYTES; i++) scorer[i] = u_i2c.data_buf[i];
  arm();
  fork
    u_fe.run(frames);
    upset_reset_sync(flops, 8, upsets);
  join
  sb.check(bd_counter(CNT_MISSING) == 0 && bd_counter(CNT_DROPPED) == 0 && bd_counter(CNT_TAG_ERRORS) == 0,
           $sformatf("MISSING %0d, DROPPED %0d, TAG_ERRORS %0d after the upsets, expected 0", bd_counter(CNT_MISSING),
                     bd_counter(CNT_DROPPED), bd_counter(CNT_TAG_ERRORS)));
  final_checks();
  sb.check(sb.accepted == frames, $sformatf("%0d frames accepted of %0d", sb.accepted, frames));

  // Configuration as loaded
  check_core_config(ctrl_signed | 8'h01, cfg_ii, cfg_egress_periods, cfg_egress_step, cfg_link, "after the upsets");
  read_back_core_config(ctrl_signed | 8'h01, "after the upsets");
  host_fetch(ADDR_SCORE_MEAN_FIRST, SCORER_BYTES, "scorer configuration");
  for (int i = 0; i < SCORER_BYTES; i++)
    sb.check(u_i2c.data_buf[i] == scorer[i], $sformatf("scorer register %h reads %h after the upsets, loaded %h",
                                                       ADDR_SCORE_MEAN_FIRST + i, u_i2c.data_buf[i], scorer[i]));
  $display("%0d reset synchronizer upsets in %0d frames", upsets, frames);

  // Reset still acts, with a frame in flight
  u_fe.start_at(next_slot());
  u_fe.run(4);
  hard_reset_timing("reset after the upsets");
  u_trig.quiet = 1;
  u_ro.quiet = 1;
  sb.flush();
  tsb.flush();
  u_ro.flush();
  repeat (2) @(negedge clk);
  rst_n = 1;
  wait_state(SEQ_CONFIG, INIT_LIMIT, "end of INIT after reset");
  host_fetch(ADDR_SCORE_MEAN_FIRST, SCORER_BYTES, "scorer after reset");
  for (int i = 0; i < SCORER_BYTES; i++)
    sb.check(u_i2c.data_buf[i] == 0, $sformatf("scorer register %h reads %h after reset", ADDR_SCORE_MEAN_FIRST + i,
                                               u_i2c.data_buf[i]));
  check_counters("after reset");
  sb.check(u_trig.quiet_violations == 0 && u_ro.quiet_violations == 0, "outputs after reset");
  u_trig.quiet = 0;
  u_ro.quiet = 0;

  load_configuration();
  set_scorer(1, 60, ctrl_signed[CTRL_LATENT_SIGNED]);
  arm();
  u_fe.run(20);
  final_checks();
endtask

// GOLDEN SLOT WITH TABLE ERRORS
task automatic golden_bench_setup();
  set_scorer(2, 70, ctrl_signed[CTRL_LATENT_SIGNED]);
endtask

// Every decision and packet, the variant's counters and an empty pipe
task automatic golden_bench_drain();
  final_checks();
endtask

// DISPATCH
task automatic run_control_test(string name);
  case (name)
    "selftest_golden_ecc": test_selftest_golden_ecc();
    "selftest_golden_double": test_selftest_golden_double();
    "reset_sync_upset": test_reset_sync_upset();
    default: $fatal(1, "FAIL: unknown test %s", name);
  endcase
endtask
