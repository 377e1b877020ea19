[options]
mode prove
depth 1
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --top am_gdm_dec_miter am_pkg.sv am_lo_delin.sv am_gdm_dec.sv am_gdm_dec_mutant.sv M20_miter.sv
prep -top am_gdm_dec_miter

[files]
rtl/common/am_pkg.sv
rtl/common/am_lo_delin.sv
rtl/gdm/am_gdm_dec.sv
build/mutants/equiv/M20/am_gdm_dec_mutant.sv
dv/mutants/M20_miter.sv
