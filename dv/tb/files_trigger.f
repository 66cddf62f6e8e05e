+define+RP_BD_RAW_MEM=dut.u_raw_pipe.u_store.g_bank[0].u_ram.mem_r
rtl/pkg/rp_pkg.sv
rtl/pkg/rp_sched_pkg.sv
rtl/pkg/rp_reg_pkg.sv
-f rtl/core.f
-f rtl/trigger.f
dv/formal/rp_tmr_reg_sva.sv
dv/formal/rp_array_sva.sv
dv/formal/rp_sequencer_sva.sv
+incdir+dv/tb
dv/tb/rp_scoreboard.sv
dv/bfm/rp_trigger_monitor.sv
dv/bfm/rp_fe_driver.sv
dv/bfm/rp_readout_monitor.sv
dv/bfm/rp_i2c_master.sv
dv/tb/tb_trigger.sv
