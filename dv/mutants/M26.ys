# The extra pass of the writer loop assigns one element past the end of write_base, which the
# language drops. Both builds at the formal size (4 contexts, 64-bit words) must therefore
# elaborate to the same netlist.

# EGRESS BUILD
read_slang --top am_tbuf -G EGRESS=1 -G CTX_COUNT=4 -G DATA_BITS=64 -G SLOT_COUNT=4 -G POOL_PAGES=12 -G CAP_PAGES=2 -f rtl/am_tbuf.f
prep -flatten -top am_tbuf
memory_map
async2sync
rename am_tbuf gold
design -stash gold
read_slang --top am_tbuf -G EGRESS=1 -G CTX_COUNT=4 -G DATA_BITS=64 -G SLOT_COUNT=4 -G POOL_PAGES=12 -G CAP_PAGES=2 -f build/mutants/equiv/M26/am_tbuf.f
prep -flatten -top am_tbuf
memory_map
async2sync
rename am_tbuf gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert

# INGRESS BUILD
design -reset
read_slang --top am_tbuf -G EGRESS=0 -G CTX_COUNT=4 -G DATA_BITS=64 -G SLOT_COUNT=4 -G POOL_PAGES=12 -G CAP_PAGES=2 -f rtl/am_tbuf.f
prep -flatten -top am_tbuf
memory_map
async2sync
rename am_tbuf gold
design -stash gold
read_slang --top am_tbuf -G EGRESS=0 -G CTX_COUNT=4 -G DATA_BITS=64 -G SLOT_COUNT=4 -G POOL_PAGES=12 -G CAP_PAGES=2 -f build/mutants/equiv/M26/am_tbuf.f
prep -flatten -top am_tbuf
memory_map
async2sync
rename am_tbuf gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
