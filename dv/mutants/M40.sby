[options]
mode prove
depth 1
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --top am_looh_regs_miter am_pkg.sv am_looh_pkg.sv am_looh_regs.sv am_looh_regs_mutant.sv M40_miter.sv
prep -top am_looh_regs_miter

[files]
rtl/common/am_pkg.sv
rtl/looh/am_looh_pkg.sv
rtl/looh/am_looh_regs.sv
build/mutants/equiv/M40/am_looh_regs_mutant.sv
dv/mutants/M40_miter.sv
