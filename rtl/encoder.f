rtl/core/rp_uplink_fmt.sv
rtl/top/rp_encoder_top.sv
