rtl/pkg/rp_pkg.sv
rtl/pkg/rp_reg_pkg.sv
rtl/common/rp_tmr_reg.sv
rtl/common/rp_secded_enc.sv
rtl/common/rp_secded_dec.sv
rtl/common/rp_ram_sp.sv
rtl/core/rp_raw_queue.sv
rtl/core/rp_raw_store.sv
rtl/core/rp_raw_readout.sv
rtl/core/rp_raw_pipe.sv
dv/unit/raw_pipe/tb_raw_pipe.sv
