rtl/pkg/rp_pkg.sv
rtl/pkg/rp_sched_pkg.sv
rtl/common/rp_tmr_reg.sv
rtl/common/rp_rst_sync.sv
dv/unit/tmr/tb_rst_sync.sv
dv/unit/tmr/tb_tmr.sv
