set clock_period 10.4
set io_max [expr {0.3 * $clock_period}]
set io_min 0.0

create_clock -name clk -period $clock_period [get_ports i_clk]

# PORTS
set inputs [all_inputs -no_clocks]

set_input_delay  -max $io_max -clock clk $inputs
set_input_delay  -min $io_min -clock clk $inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]
