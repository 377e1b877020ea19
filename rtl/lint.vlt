`verilator_config
// Package constants are shared by all units; a build that uses a subset is not at fault.
lint_off -rule UNUSEDPARAM -file "*/am_pkg.sv"
// am_ohm takes only LOS from the receiver status; its alignment flags arrive with the beats they belong to.
lint_off -rule UNUSEDSIGNAL -file "*/ohm/am_ohm.sv" -match "*lrx_ohm_status*"
// am_gmx: an ingress read returns the context it was issued for; only the bound checker compares it.
lint_off -rule UNUSEDSIGNAL -file "*/gmx/am_gmx.sv" -match "*tbuf_gmx_rd_word*"
// am_gdm: both receive ports demap alike, so the PORT parameter only names the instance.
lint_off -rule UNUSEDPARAM -file "*/gdm/am_gdm.sv" -match "*PORT*"
// am_gdm: the multiframe index comes from the multiframe byte, so the MFAS carried with each word is not needed.
lint_off -rule UNUSEDSIGNAL -file "*/gdm/am_gdm.sv" -match "*ohm_gdm_word*"
