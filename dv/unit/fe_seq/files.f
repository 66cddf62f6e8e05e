rtl/pkg/rp_pkg.sv
rtl/common/rp_tmr_reg.sv
rtl/common/rp_vote3.sv
rtl/common/rp_secded_enc.sv
rtl/common/rp_secded_dec.sv
rtl/core/rp_fe_port.sv
rtl/core/rp_sequencer.sv
dv/unit/fe_seq/tb_fe_seq.sv
