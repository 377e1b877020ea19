`verilator_config
// Package constants are shared by all units; a build that uses a subset is not at fault.
lint_off -rule UNUSEDPARAM -file "*/am_pkg.sv"
