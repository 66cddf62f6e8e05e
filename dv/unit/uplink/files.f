rtl/pkg/rp_pkg.sv
rtl/core/rp_egress.sv
rtl/core/rp_uplink_fmt.sv
dv/unit/uplink/tb_uplink.sv
