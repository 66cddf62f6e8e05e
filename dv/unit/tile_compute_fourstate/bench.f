rtl/pkg/rp_pkg.sv
rtl/pkg/rp_sched_pkg.sv
dv/unit/tile_compute_fourstate/tb_tile_compute_fourstate.sv
