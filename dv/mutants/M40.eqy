[gold]
read_slang --top am_looh_regs rtl/common/am_pkg.sv rtl/looh/am_looh_pkg.sv rtl/looh/am_looh_regs.sv
prep -top am_looh_regs
flatten

[gate]
read_slang --top am_looh_regs rtl/common/am_pkg.sv rtl/looh/am_looh_pkg.sv build/mutants/equiv/M40/am_looh_regs.sv
prep -top am_looh_regs
flatten

# The reset value of the held write flag is never read: the flag is loaded with every request
# that waits for the engine, before the state that reads it
[match am_looh_regs]
gold-nomatch /op_is_tti_q/
gate-nomatch /op_is_tti_q/

[strategy sby]
use sby
depth 3
engine smtbmc yices
