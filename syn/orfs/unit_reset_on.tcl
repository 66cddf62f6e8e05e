# Time the reset again before the constraints are written for placement, except at the
# synchronizer, whose reset pin is asynchronous.
unset_path_exceptions -from [get_ports i_rst_n]
if { $::env(DESIGN_NAME) eq "rp_rst_sync" } {
  set_false_path -from [get_ports i_rst_n]
}
