# REFERENCE REGISTER AND HOLD REPAIR
# Once the clock tree is built, the port delays move to the register with the median
# insertion delay. The egress and the configuration store have more inputs than a fifth of
# their instances, where the resizer stops by default, so repair may insert as many buffers
# as the unit has instances.
source $::env(UNIT_BUDGET_TCL)
rename repair_timing_helper repair_timing_helper_flow

proc repair_timing_helper { args } {
  set period [get_property [get_clocks clk] period]
  unit_port_budgets $::env(DESIGN_NAME) $period [get_pins [unit_reference_pin]]
  repair_timing_helper_flow {*}$args -max_buffer_percent 100
}
