rtl/pkg/rp_pkg.sv
rtl/pkg/rp_sched_pkg.sv
rtl/common/rp_secded_dec.sv
rtl/common/rp_tmr_reg.sv
rtl/common/rp_vote3.sv
rtl/common/rp_ram_sp.sv
rtl/array/rp_tile_maint.sv
rtl/array/rp_tile_ctrl.sv
rtl/array/rp_tile_mem.sv
dv/unit/tile_mem/tb_tile_mem.sv
+incdir+dv/unit/tile_mem
