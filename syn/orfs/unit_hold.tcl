# HOLD REPAIR
# Every output must hold for a tenth of the period after the edge, so a small unit with many
# outputs needs delay cells on most of them. The resizer stops at hold buffers worth 20 % of
# the instances by default, which the configuration store and the egress exceed.
#
# Output hold is checked against a fixed required time, and it fell by up to 0.33 ns from the
# global-route estimate to the extracted routes (rp_scorer at -0.06 ns after repair to
# 0.2 ns). Repair therefore runs with the minimum output delay 0.2 ns tighter than the SDC and
# puts it back afterwards, which gives outputs twice the margin of register endpoints.
rename repair_timing_helper repair_timing_helper_flow

proc repair_timing_helper { args } {
  set output_hold_extra 0.2
  set io_latency [expr {0.1 * [get_property [get_clocks clk] period]}]
  set outputs [all_outputs]
  set_output_delay -min [expr {-$io_latency - $output_hold_extra}] -clock clk $outputs
  repair_timing_helper_flow {*}$args -max_buffer_percent 100
  set_output_delay -min [expr {-$io_latency}] -clock clk $outputs
}
