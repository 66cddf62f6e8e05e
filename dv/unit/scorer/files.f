rtl/pkg/rp_pkg.sv
rtl/pkg/rp_reg_pkg.sv
rtl/common/rp_tmr_reg.sv
rtl/core/rp_scorer.sv
dv/unit/scorer/tb_scorer.sv
