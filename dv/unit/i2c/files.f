rtl/pkg/rp_pkg.sv
rtl/pkg/rp_sched_pkg.sv
rtl/pkg/rp_reg_pkg.sv
rtl/common/rp_tmr_reg.sv
rtl/common/rp_sync.sv
rtl/common/rp_secded_enc.sv
rtl/common/rp_vote3.sv
rtl/core/rp_cfg_store.sv
rtl/core/rp_swap_ctrl.sv
rtl/core/rp_upset_mon.sv
rtl/core/rp_regfile.sv
rtl/core/rp_i2c_target.sv
dv/bfm/rp_i2c_master.sv
dv/unit/i2c/tb_i2c.sv
