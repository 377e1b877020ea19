[gold]
read_verilog -lib build/mutants/equiv/macros.v
read_slang --top am_fecd_delay rtl/common/am_pkg.sv rtl/fecd/am_fecd_pkg.sv rtl/common/am_ram_sp.sv rtl/fecd/am_fecd_delay.sv
prep -top am_fecd_delay
memory_map
opt_clean -purge

# The fifth bank is connected to an element past the end of the read data arrays, which slang
# rejects unless told to drop the connection as Verilator does
[gate]
read_verilog -lib build/mutants/equiv/macros.v
read_slang -Wno-index-oob --top am_fecd_delay rtl/common/am_pkg.sv rtl/fecd/am_fecd_pkg.sv rtl/common/am_ram_sp.sv build/mutants/equiv/M28/am_fecd_delay.sv
prep -top am_fecd_delay
memory_map
opt_clean -purge

[match am_fecd_delay]
gate-nomatch /g_bank\[4\]\..*/

[strategy sby]
use sby
depth 3
engine smtbmc yices
