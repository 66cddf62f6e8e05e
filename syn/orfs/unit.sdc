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
# The register file loads the write data when it sends the command to the tiles and holds it
# until the tile has answered. A tile registers the command on arrival and writes the SRAM no
# earlier than the cycle after, at once in CONFIG and in the reserved step's slot in RUN, so
# the bus from the register file to the SRAM data pins has two cycles, on either side of the
# unit boundary.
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

# RESET SYNCHRONIZER
# The block's reset pin is asynchronous to the clock, and the chains that it clears resolve
# its release in their first flop.
if { $::env(DESIGN_NAME) eq "rp_rst_sync" } {
  set_false_path -from [get_ports i_rst_n]
}
