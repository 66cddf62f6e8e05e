rtl/pkg/rp_pkg.sv
rtl/pkg/rp_reg_pkg.sv
rtl/common/rp_tmr_reg.sv
rtl/core/rp_egress.sv
rtl/core/rp_uplink_fmt.sv
dv/formal/rp_uplink_fmt_sva.sv
dv/unit/uplink/tb_uplink.sv
