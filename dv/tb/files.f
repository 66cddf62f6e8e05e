rtl/pkg/rp_pkg.sv
rtl/pkg/rp_sched_pkg.sv
rtl/pkg/rp_reg_pkg.sv
-f rtl/core.f
-f rtl/encoder.f
dv/formal/rp_tmr_reg_sva.sv
dv/formal/rp_array_sva.sv
dv/formal/rp_sequencer_sva.sv
dv/formal/rp_uplink_fmt_sva.sv
+incdir+dv/tb
dv/tb/rp_scoreboard.sv
dv/bfm/rp_fe_driver.sv
dv/bfm/rp_uplink_monitor.sv
dv/bfm/rp_i2c_master.sv
dv/tb/tb_encoder.sv
