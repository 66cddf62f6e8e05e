rtl/pkg/rp_pkg.sv
rtl/pkg/rp_reg_pkg.sv
rtl/common/rp_tmr_reg.sv
rtl/common/rp_vote3.sv
rtl/core/rp_swap_ctrl.sv
rtl/core/rp_sequencer.sv
dv/formal/rp_tmr_reg_sva.sv
dv/formal/rp_sequencer_sva.sv
dv/unit/swap/tb_swap.sv
