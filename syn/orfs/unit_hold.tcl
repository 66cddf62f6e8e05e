# Every output of a unit must hold for a tenth of the period after the edge, so a small unit
# with many outputs needs delay cells on most of them. The resizer stops at hold buffers worth
# 20 % of the instances by default, which the configuration store and the egress exceed.
rename repair_timing_helper repair_timing_helper_flow

proc repair_timing_helper { args } {
  repair_timing_helper_flow {*}$args -max_buffer_percent 100
}
