rtl/pkg/rp_pkg.sv
rtl/pkg/rp_sched_pkg.sv
rtl/common/rp_tmr_reg.sv
rtl/common/rp_clk_gate.sv
rtl/array/rp_tile_compute.sv
dv/unit/tile_compute/rp_compute_model_pkg.sv
dv/unit/tile_compute/tb_tile_compute.sv
