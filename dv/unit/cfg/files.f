rtl/pkg/rp_pkg.sv
rtl/pkg/rp_reg_pkg.sv
rtl/common/rp_tmr_reg.sv
rtl/core/rp_cfg_store.sv
rtl/core/rp_upset_mon.sv
dv/unit/cfg/tb_cfg.sv
