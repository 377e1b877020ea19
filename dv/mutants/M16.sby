[options]
mode prove
depth 1
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --top am_gmx_cm_miter am_pkg.sv am_gmx_cm.sv am_gmx_cm_mutant.sv M16_miter.sv
prep -top am_gmx_cm_miter

[files]
rtl/common/am_pkg.sv
rtl/gmx/am_gmx_cm.sv
build/mutants/equiv/M16/am_gmx_cm_mutant.sv
dv/mutants/M16_miter.sv
