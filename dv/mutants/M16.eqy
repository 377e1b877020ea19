[gold]
read_slang --top am_gmx_cm rtl/common/am_pkg.sv rtl/gmx/am_gmx_cm.sv
prep -top am_gmx_cm

[gate]
read_slang --top am_gmx_cm rtl/common/am_pkg.sv build/mutants/equiv/M16/am_gmx_cm.sv
prep -top am_gmx_cm

# The stage 6 hit flag is read only with a valid stage 6, so it is proved inside its readers
[match am_gmx_cm]
gold-nomatch s6_hit_q
gate-nomatch s6_hit_q
gold-nomatch s6_valid_q
gate-nomatch s6_valid_q

[strategy sby]
use sby
depth 3
engine smtbmc yices
