# 96 MHz, rounded down to a 10.4 ns period
set clock_period 10.4

# CLOCK SKEW BETWEEN UNITS
# The top-level tree is built to reach the clock pin of every unit within 0.1 ns of every
# other. A register inside a unit sees the edge later than its pin, by the unit's own tree,
# and its output changes no earlier than its clock-to-output time after that (0.106 ns for
# sg13g2_dfrbpq_1 at the fast corner with the sharpest clock slew and no load). Every output
# of a unit is launched by a register, so it changes after its own pin has seen the edge by
# more than the skew bound, and it needs no hold delay. Each input is then timed for hold as
# if it changed at its own pin's edge, which pads the inputs by the unit's own tree and the
# hold time of its registers, on the receiving side where the input budget has room for it.
set skew_bound 0.1
set hold_in  0.0
set hold_out 0.0

# PORT BUDGETS (SLOW CORNER)
# A connection fits the period when the launching unit's output arrival, the wire and the
# skew bound add up to no more than the arrival that the receiving unit's inputs assume. The
# wire allowances are for repeated wires on the flow's average signal RC, 0.39 ns/mm at the
# slow corner (2.62 ns for 6.68 mm in the edge-link estimate of the layout notes).
#   neighbour   2.5 mm    adjacent units, tile to tile, column 3 to the egress
#   array       6.2 mm    one unit to all 16 tiles or back (half the array's perimeter)
#   far leg     4.4 mm    front end to the corner register of links 8 to 15
set input_arrival   5.2
set wire_neighbour  1.0
set wire_array      2.4
set wire_far_leg    1.7
set output_neighbour [expr {$input_arrival - $wire_neighbour - $skew_bound}]
set output_array     [expr {$input_arrival - $wire_array - $skew_bound}]

# The corner register has nothing but its input buffer and setup time behind its inputs, so
# it takes the front end's late launch from the gain stage.
set input_arrival_corner 8.4
set output_far_leg [expr {$input_arrival_corner - $wire_far_leg - $skew_bound}]

create_clock -name clk -period $clock_period [get_ports i_clk]

# PORTS
set inputs  [all_inputs -no_clocks]
set outputs [all_outputs]
set design  $::env(DESIGN_NAME)

if { $design eq "rp_edge_reg" } {
  set_input_delay -max $input_arrival_corner -clock clk $inputs
} else {
  set_input_delay -max $input_arrival -clock clk $inputs
}
set_input_delay -min $hold_in -clock clk $inputs

# Outputs that reach every tile of the array, or that every tile drives into the array's
# registers, take the array wire. So do the input links, whose longest legs run along most of
# an array edge (W and N links from the front end, S links from the south-west corner).
switch -- $design {
  rp_tile {
    set array_outputs [get_ports -quiet {o_mem_* o_exec_* o_scrub_* o_stuck o_maint_armed* o_lockstep_err o_tmr_mismatch o_running o_step*}]
  }
  rp_sequencer {
    set array_outputs [get_ports -quiet {o_sync_*}]
  }
  rp_regfile {
    set array_outputs [get_ports -quiet {o_mem_cmd* o_mem_wdata*}]
  }
  rp_cfg_store {
    set array_outputs [get_ports -quiet {o_cfg*}]
  }
  rp_fe_port {
    set array_outputs [get_ports -quiet {o_edge_*}]
  }
  rp_edge_reg {
    set array_outputs [get_ports -quiet {o_link_*}]
  }
  default {
    set array_outputs {}
  }
}
set far_outputs [get_ports -quiet {o_far_*}]

set_output_delay -max [expr {$clock_period - $output_neighbour}] -clock clk $outputs
if { [llength $array_outputs] > 0 } {
  set_output_delay -max [expr {$clock_period - $output_array}] -clock clk $array_outputs
}
if { [llength $far_outputs] > 0 } {
  set_output_delay -max [expr {$clock_period - $output_far_leg}] -clock clk $far_outputs
}
set_output_delay -min [expr {-$hold_out}] -clock clk $outputs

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
