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
dv/formal/rp_tmr_reg_sva.sv
dv/formal/rp_array_sva.sv
dv/unit/array/tb_array.sv
+incdir+dv/unit/array
