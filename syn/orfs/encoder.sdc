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

# MEMORY WRITE DATA
# The register file loads the write data when it sends the command to the tiles and holds it
# until the tile has answered. A tile registers the command on arrival and writes the SRAM no
# earlier than the cycle after, in CONFIG and in RUN alike, so the bus to the SRAM data pins
# has two cycles.
set wdata_pins [get_pins u_core/u_array/i_mem_wdata*]
set_multicycle_path -setup 2 -through $wdata_pins
set_multicycle_path -hold 1 -through $wdata_pins
