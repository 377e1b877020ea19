[options]
mode prove
depth 1
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --top am_amp_asm_miter am_pkg.sv am_amp_asm.sv am_amp_asm_mutant.sv M43_miter.sv
prep -top am_amp_asm_miter

[files]
rtl/common/am_pkg.sv
rtl/amp/am_amp_asm.sv
build/mutants/equiv/M43/am_amp_asm_mutant.sv
dv/mutants/M43_miter.sv
