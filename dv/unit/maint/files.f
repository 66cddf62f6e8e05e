rtl/pkg/rp_pkg.sv
rtl/pkg/rp_sched_pkg.sv
rtl/common/rp_clk_gate.sv
rtl/common/rp_ram_sp.sv
rtl/common/rp_secded_dec.sv
rtl/common/rp_tmr_reg.sv
rtl/common/rp_vote3.sv
rtl/array/rp_tile_ctrl.sv
rtl/array/rp_tile_maint.sv
rtl/array/rp_tile_mem.sv
rtl/array/rp_tile_switch.sv
rtl/array/rp_tile_compute.sv
rtl/array/rp_tile.sv
rtl/array/rp_array.sv
rtl/core/rp_sequencer.sv
dv/unit/maint/tb_maint.sv
