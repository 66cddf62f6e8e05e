# Port bus of a port bit
proc port_bus { name } {
  regsub {(\[[0-9]+\])+$} $name {} bus
  return $bus
}

proc nanoseconds { time } {
  return [sta::time_sta_ui $time]
}

# Port delays are given relative to the clock at the unit's reference register, which the
# path carries as its target clock delay.
proc path_required { path } {
  return [expr {[nanoseconds [$path data_required_time]] - [nanoseconds [$path target_clk_delay]]}]
}

proc path_arrival { path } {
  return [expr {[nanoseconds [$path data_arrival_time]] - [nanoseconds [$path target_clk_delay]]}]
}

# Number of cycles that the SDC gives a path to an output: the capture edge is the required
# time plus the output delay.
proc path_cycles { path period } {
  return [expr {round(([path_required $path] + [nanoseconds [$path margin]]) / $period)}]
}

# PORT-TO-PORT PATHS
# Worst path from each input bus to each output bus in one scene, as a dict keyed by the two
# buses with the delay between the pins, the slack and the cycles of the path. The search
# runs once per input bus, so every pair of buses with a path is found with one path per
# output bit.
proc port_paths { scene } {
  set period [get_property [get_clocks clk] period]
  set inputs [dict create]
  foreach port [all_inputs -no_clocks] {
    dict lappend inputs [port_bus [get_full_name $port]] $port
  }

  set worst [dict create]
  dict for {from ports} $inputs {
    set paths [find_timing_paths -from $ports -to [all_outputs] -path_delay max -scenes $scene \
      -group_path_count 1000000 -endpoint_path_count 1]
    foreach path $paths {
      set to [port_bus [get_full_name [get_property $path endpoint]]]
      set start [lindex [get_property $path points] 0]
      set delay [expr {[nanoseconds [$path data_arrival_time]] - [get_property $start arrival]}]
      set slack [nanoseconds [$path slack]]
      if { ![dict exists $worst "$from $to"] || $slack < [lindex [dict get $worst "$from $to"] 1] } {
        dict set worst "$from $to" [list $delay $slack [path_cycles $path $period]]
      }
    }
  }
  return $worst
}

# OUTPUT ARRIVAL
# Latest arrival from a register or macro at each output bus in one scene, with the earliest
# required arrival of its bits as the SDC sets it, both after the edge at the reference
# register
proc output_arrivals { scene } {
  set arrivals [dict create]
  set paths [find_timing_paths -from [all_registers -clock_pins] -to [all_outputs] -path_delay max \
    -scenes $scene -group_path_count 1000000 -endpoint_path_count 1]
  foreach path $paths {
    set bus [port_bus [get_full_name [get_property $path endpoint]]]
    set arrival [path_arrival $path]
    set required [path_required $path]
    if { [dict exists $arrivals $bus] } {
      lassign [dict get $arrivals $bus] latest earliest
      set arrival [expr {max($arrival, $latest)}]
      set required [expr {min($required, $earliest)}]
    }
    dict set arrivals $bus [list $arrival $required]
  }
  return $arrivals
}
