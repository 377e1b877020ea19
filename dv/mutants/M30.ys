# The extra pass of the constant function writes one element past the frame slot table, which
# the language drops. The demapper has one size, and with its RAM macros as black boxes the
# design and the mutant must elaborate to the same netlist. slang reports that write as an
# out-of-bounds error by default, so it is read as a warning here in both copies.
read_verilog -lib build/mutants/equiv/macros.v
read_slang -Wno-error=index-oob --top am_gdm -f rtl/am_gdm.f
prep -flatten -top am_gdm
memory_map
async2sync
rename am_gdm gold
design -stash gold

read_verilog -lib build/mutants/equiv/macros.v
read_slang -Wno-error=index-oob --top am_gdm -f build/mutants/equiv/M30/am_gdm.f
prep -flatten -top am_gdm
memory_map
async2sync
rename am_gdm gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
