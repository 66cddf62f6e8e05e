rtl/pkg/rp_pkg.sv
rtl/pkg/rp_sched_pkg.sv
rtl/common/rp_clk_gate.sv
rtl/array/rp_tile_switch.sv
dv/unit/tile_switch/tb_tile_switch.sv
