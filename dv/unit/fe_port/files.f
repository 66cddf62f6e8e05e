rtl/pkg/rp_pkg.sv
rtl/pkg/rp_reg_pkg.sv
rtl/common/rp_tmr_reg.sv
rtl/common/rp_vote3.sv
rtl/common/rp_secded_enc.sv
rtl/common/rp_secded_dec.sv
rtl/common/rp_clk_gate.sv
rtl/common/rp_latch.sv
rtl/common/rp_latch_ram.sv
rtl/core/rp_cfg_table.sv
rtl/core/rp_fe_port.sv
rtl/core/rp_edge_reg.sv
rtl/core/rp_selftest.sv
dv/unit/fe_port/tb_fe_port.sv
