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
rtl/core/rp_swap_ctrl.sv
rtl/core/rp_sequencer.sv
dv/formal/rp_tmr_reg_sva.sv
dv/formal/rp_sequencer_sva.sv
dv/unit/fe_seq/tb_fe_seq.sv
