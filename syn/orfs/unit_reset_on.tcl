# Time the reset again before the constraints are written for placement.
unset_path_exceptions -from [get_ports i_rst_n]
