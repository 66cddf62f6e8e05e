`verilator_config
// Package constants serve every unit; a build of one unit leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// Field extractors take the whole schedule word and read only their own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/rp_sched_pkg.sv"
