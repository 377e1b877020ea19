`verilator_config
// Package constants are shared by all units; a build that uses a subset is not at fault.
lint_off -rule UNUSEDPARAM -file "*/am_pkg.sv"
// am_ohm takes only LOS from the receiver status; its alignment flags arrive with the beats they belong to.
lint_off -rule UNUSEDSIGNAL -file "*/ohm/am_ohm.sv" -match "*lrx_ohm_status*"
