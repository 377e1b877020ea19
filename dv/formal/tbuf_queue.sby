[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top am_tbuf_queue_formal rtl/common/am_pkg.sv rtl/tbuf/am_tbuf_pkg.sv rtl/common/am_ram_sp.sv rtl/tbuf/am_tbuf_bank.sv am_tbuf_queue_formal.sv
prep -top am_tbuf_queue_formal
async2sync
chformal -lower

[files]
rtl/common/am_pkg.sv ../../rtl/common/am_pkg.sv
rtl/tbuf/am_tbuf_pkg.sv ../../rtl/tbuf/am_tbuf_pkg.sv
rtl/common/am_ram_sp.sv ../../rtl/common/am_ram_sp.sv
rtl/tbuf/am_tbuf_bank.sv ../../rtl/tbuf/am_tbuf_bank.sv
am_tbuf_queue_formal.sv
