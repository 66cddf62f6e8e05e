rtl/pkg/rp_pkg.sv
rtl/common/rp_secded_enc.sv
rtl/common/rp_secded_dec.sv
rtl/common/rp_clk_gate.sv
rtl/common/rp_latch.sv
rtl/common/rp_latch_ram.sv
rtl/core/rp_cfg_table.sv
dv/unit/cfg_table/tb_cfg_table.sv
