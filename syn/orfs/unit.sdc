# 96 MHz, rounded down to a 10.4 ns period
set clock_period 10.4

# Every port of a unit faces a register in the neighbouring unit, so 30 % of the period is
# left outside for the far register and the wire between the units.
set io_max [expr {0.3 * $clock_period}]

# The far register sits behind the same clock tree, and a tenth of the period is taken for
# its insertion delay. An input changes no earlier than that after the edge, and an output
# must hold for as long. With zero here the flow pads every input with hold buffers to cover
# this unit's own insertion delay, which on the chip the neighbour's tree already covers.
set io_latency [expr {0.1 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports i_clk]

# PORTS
set inputs [all_inputs -no_clocks]

set_input_delay  -max $io_max -clock clk $inputs
set_input_delay  -min $io_latency -clock clk $inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min [expr {-$io_latency}] -clock clk [all_outputs]

# MEMORY WRITE DATA
# The register file loads the write data with the command and holds it until the tile has
# answered, and commands run only while the array is stopped. A tile writes the data one
# cycle after the command reaches it, so the bus from the register file to the SRAM data
# pins has two cycles, on either side of the unit boundary.
set wdata_in [get_ports -quiet i_mem_wdata*]
if { [llength $wdata_in] > 0 } {
  set_multicycle_path -setup 2 -from $wdata_in
  set_multicycle_path -hold 1 -from $wdata_in
}
set wdata_out [get_ports -quiet o_mem_wdata*]
if { [llength $wdata_out] > 0 } {
  set_multicycle_path -setup 2 -to $wdata_out
  set_multicycle_path -hold 1 -to $wdata_out
}

# LINK CONFIGURATION
# LINK_CFG is written only in CONFIG, while the links are idle, and a frame can enter the
# front end no earlier than the next I2C command. The path from the voted link configuration
# through the pair multiplexers to the links therefore has two cycles. It is a port-to-port
# path, and the hold delay cells that the link outputs need sit on it.
set link_cfg_in [get_ports -quiet i_link_cfg*]
if { [llength $link_cfg_in] > 0 } {
  set_multicycle_path -setup 2 -from $link_cfg_in
  set_multicycle_path -hold 1 -from $link_cfg_in
}
