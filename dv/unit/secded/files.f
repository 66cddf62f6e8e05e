rtl/pkg/rp_pkg.sv
rtl/pkg/rp_sched_pkg.sv
rtl/common/rp_secded_enc.sv
rtl/common/rp_secded_dec.sv
dv/unit/secded/tb_secded.sv
