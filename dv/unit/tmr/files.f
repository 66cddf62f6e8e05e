rtl/pkg/rp_pkg.sv
rtl/pkg/rp_sched_pkg.sv
rtl/common/rp_tmr_reg.sv
dv/unit/tmr/tb_tmr.sv
