# 96 MHz, rounded down to a 10.4 ns period
set clock_period 10.4

create_clock -name clk -period $clock_period [get_ports i_clk]

# PORTS
source $::env(UNIT_BUDGET_TCL)
set register_clocks [get_pins -of_objects [all_registers -edge_triggered] \
  -filter "direction == input && is_clock"]
set first_register [lindex [lsort [lmap pin $register_clocks {get_full_name $pin}]] 0]
unit_port_budgets $::env(DESIGN_NAME) $clock_period [get_pins $first_register]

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
# through the pair multiplexers to the links therefore has two cycles.
set link_cfg_in [get_ports -quiet i_link_cfg*]
if { [llength $link_cfg_in] > 0 } {
  set_multicycle_path -setup 2 -from $link_cfg_in
  set_multicycle_path -hold 1 -from $link_cfg_in
}
