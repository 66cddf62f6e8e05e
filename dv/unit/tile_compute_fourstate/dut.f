--top rp_tile_compute
rtl/pkg/rp_pkg.sv
rtl/pkg/rp_sched_pkg.sv
rtl/common/rp_tmr_reg.sv
rtl/common/rp_clk_gate.sv
rtl/array/rp_tile_compute.sv
