# HOLD REPAIR
# Inputs are timed for hold as if they changed at the unit's own clock pin, so every input
# that reaches a register gets delay cells for the unit's own tree. The egress and the
# configuration store have more inputs than a fifth of their instances, where the resizer
# stops by default, so repair may insert as many buffers as the unit has instances.
rename repair_timing_helper repair_timing_helper_flow

proc repair_timing_helper { args } {
  repair_timing_helper_flow {*}$args -max_buffer_percent 100
}
