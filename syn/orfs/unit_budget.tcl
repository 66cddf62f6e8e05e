# PORT BUDGETS
# Port delays are given relative to the clock at a reference register of the unit, because
# the top-level tree balances the registers of all units, not their clock pins. Before CTS
# every register sees the ideal edge, so any register serves. After CTS the register with the
# median insertion delay is taken, so a deep tree inside a unit (the tile's, built around its
# SRAM clock pins) is neither charged to its outputs nor credited to its inputs.
#
# Registers of two units see the edge within 0.1 ns of each other. An output may change
# 0.1 ns before its reference register sees the edge, which covers the unit's own earliest
# registers, and an input may therefore change 0.2 ns before the receiving reference. Hold
# delay, where needed, sits on the receiving side.
set ::skew_bound    0.1
set ::output_early  0.1
set ::input_early   [expr {$::skew_bound + $::output_early}]

# A connection fits the period when the launching unit's output arrival, the wire and the
# skew bound add up to no more than the arrival that the receiving unit's inputs assume, all
# at the slow corner. The wire allowances are for repeated wires on the flow's average signal
# RC, 0.39 ns/mm (2.62 ns for 6.68 mm in the edge-link estimate of the layout notes), counted
# from the input of the first repeater to the receiving pin. The array is 3,600 x 3,080 um,
# four tiles of 900 x 770 um on a side.
#
#   class       wire    length   connections
#   neighbour   1.0 ns  2.5 mm   adjacent units, tile to tile, column 3 to the egress
#   array       2.62 ns 6.68 mm  every tile to the array's registers, configuration to every
#                                tile (half the array's perimeter)
#   broadcast   2.62 ns 6.68 mm  syncs and memory commands to every tile, which the tile uses
#                                in their arrival cycle, so they leave straight from a register,
#                                and the soft reset to every unit
#   reset       2.62 ns 6.68 mm  reset release from the synchronizer's vote to every unit
#   far leg     1.8 ns  4.6 mm   front end to the corner register of links 8 to 15
#   corner leg  1.3 ns  3.3 mm   corner register to the tiles of column 3 or row 3
# The corner register has only an input buffer, its hold delay and its setup time behind its
# inputs, about 1 ns at the slow corner, so its link inputs may arrive late. That leaves the
# front end's far outputs the gain multiplier of the cycle before. Its reset arrives as at any
# other unit, and its soft reset in the broadcast class. The tile's paths from the broadcast
# inputs kept 1.45 ns at an arrival of 3.9 ns (make pnr-unit UNIT=rp_tile), so the class
# arrives at 4.4 ns and leaves its drivers 1.68 ns.
set ::input_arrival           5.2
set ::input_arrival_broadcast 4.4
set ::input_arrival_corner    9.2

# FAR LEG HOLD
# Behind a link input that arrives at 9.2 ns the corner register has room for one delay cell,
# about 0.58 ns at the slow corner and 0.25 ns at the fast one, so an input that may change
# 0.2 ns before the edge keeps little hold margin. The far leg's wire is therefore counted at
# its least delay. The front end sits off the north-west corner of the array and the corner
# registers at the north-east and south-west corners, so a far leg is at least the array's
# height, 3.08 mm. On Metal5 alone, the layer of least RC in the platform data, driven by a
# sg13g2_buf_16 with no repeater, 2.64 mm took 0.164 ns at the fast corner from the driver's
# output to the receiving pin (OpenSTA, 20 RC segments), and a longer wire takes longer. We
# take 0.15 ns, and the top level must not route a far leg faster.
set ::wire_far_leg_min   0.15
set ::input_early_corner [expr {$::input_early - $::wire_far_leg_min}]

set ::wire_neighbour  1.0
set ::wire_broadcast  2.62
set ::wire_array      2.62
set ::wire_reset      2.62
set ::wire_far_leg    1.8
set ::wire_corner_leg 1.3

set ::output_neighbour  [expr {$::input_arrival - $::wire_neighbour - $::skew_bound}]
set ::output_broadcast  [expr {$::input_arrival_broadcast - $::wire_broadcast - $::skew_bound}]
set ::output_array      [expr {$::input_arrival - $::wire_array - $::skew_bound}]
set ::output_reset      [expr {$::input_arrival - $::wire_reset - $::skew_bound}]
set ::output_far_leg    [expr {$::input_arrival_corner - $::wire_far_leg - $::skew_bound}]
set ::output_corner_leg [expr {$::input_arrival - $::wire_corner_leg - $::skew_bound}]

# LOAD AND DRIVE
# Every output drives the input of a first repeater (sg13g2_buf_16, 16 fF) through at most
# 0.1 mm of wire (17 fF at the flow's 0.173 fF/um), which the top level must keep. Every
# input sees the edge at the end of a repeated segment of 0.84 mm (6.68 mm with seven
# repeaters), whose slew at the slow corner we estimate at 0.35 ns from its Elmore delay. The
# fastest edge is taken for hold.
set ::output_load          0.034
set ::input_transition_max 0.35
set ::input_transition_min 0.05

# PORT CLASSES
# Ports not named here are neighbour class. The reset input of every unit other than the
# synchronizer takes the common input arrival, which the reset class assumes.
proc unit_port_classes { design } {
  switch -- $design {
    rp_tile {
      return [dict create \
        broadcast_in {i_sync_* i_mem_cmd*} \
        array_out  {o_mem_* o_exec_* o_scrub_* o_stuck o_maint_armed* o_lockstep_err o_tmr_mismatch o_running o_step*}]
    }
    rp_seq_swap {
      return [dict create broadcast_out {o_sync_*}]
    }
    rp_regfile {
      return [dict create broadcast_out {o_mem_cmd* o_soft_reset}]
    }
    rp_cfg_store {
      return [dict create array_out {o_cfg*}]
    }
    rp_fe_port {
      return [dict create array_out {o_edge_*} far_out {o_far_*}]
    }
    rp_edge_reg {
      return [dict create corner_in {i_link_*} corner_out {o_*}]
    }
    rp_rst_sync {
      return [dict create reset_out {o_rst_n}]
    }
    default {
      return [dict create]
    }
  }
}

proc unit_class_ports { classes name } {
  if { ![dict exists $classes $name] } {
    return {}
  }
  set ports [get_ports -quiet [dict get $classes $name]]
  return [lsearch -all -inline -not -exact $ports [get_ports -quiet i_clk]]
}

proc unit_port_budgets { design period ref_pin } {
  set classes [unit_port_classes $design]
  set ref     [list -clock clk -reference_pin $ref_pin]
  set inputs  [all_inputs -no_clocks]
  set outputs [all_outputs]

  set_input_delay -max $::input_arrival {*}$ref $inputs
  set_input_delay -min [expr {-$::input_early}] {*}$ref $inputs
  # The register file drives the soft reset in the broadcast class, so every unit may take it
  # at the broadcast arrival.
  set broadcast_in [concat [unit_class_ports $classes broadcast_in] [get_ports -quiet i_soft_reset]]
  if { [llength $broadcast_in] > 0 } {
    set_input_delay -max $::input_arrival_broadcast {*}$ref $broadcast_in
  }
  set corner_in [unit_class_ports $classes corner_in]
  if { [llength $corner_in] > 0 } {
    set_input_delay -max $::input_arrival_corner {*}$ref $corner_in
    set_input_delay -min [expr {-$::input_early_corner}] {*}$ref $corner_in
  }

  set_output_delay -max [expr {$period - $::output_neighbour}] {*}$ref $outputs
  set_output_delay -min $::output_early {*}$ref $outputs
  foreach {class limit} [list broadcast_out $::output_broadcast array_out $::output_array \
                             far_out $::output_far_leg corner_out $::output_corner_leg \
                             reset_out $::output_reset] {
    set ports [unit_class_ports $classes $class]
    if { [llength $ports] > 0 } {
      set_output_delay -max [expr {$period - $limit}] {*}$ref $ports
    }
  }

  set_load $::output_load $outputs
  set_input_transition -max $::input_transition_max $inputs
  set_input_transition -min $::input_transition_min $inputs
}

# Register clock pin with the median propagated arrival at the slow corner
proc unit_reference_pin { } {
  set arrivals {}
  foreach pin [get_pins -of_objects [all_registers -edge_triggered] -filter "direction == input && is_clock"] {
    set arrival [get_property $pin arrival_max_rise]
    if { [string is double -strict $arrival] } {
      lappend arrivals [list $arrival [get_full_name $pin]]
    }
  }
  if { [llength $arrivals] == 0 } {
    error "no register clock pin with an arrival time"
  }
  set arrivals [lsort -real -index 0 $arrivals]
  return [lindex [lindex $arrivals [expr {[llength $arrivals] / 2}]] 1]
}
