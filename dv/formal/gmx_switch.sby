[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top am_gmx_formal -f rtl/am_gmx.f am_gmx_formal_chk.sv am_gmx_formal_bind.sv am_gmx_formal.sv
prep -top am_gmx_formal
chformal -lower
flatten
opt -full

[files]
rtl/am_gmx.f ../../rtl/am_gmx.f
rtl/common/am_pkg.sv ../../rtl/common/am_pkg.sv
rtl/common/am_place.sv ../../rtl/common/am_place.sv
rtl/gmx/am_gmx_tbl.sv ../../rtl/gmx/am_gmx_tbl.sv
rtl/gmx/am_gmx_cm.sv ../../rtl/gmx/am_gmx_cm.sv
rtl/gmx/am_gmx.sv ../../rtl/gmx/am_gmx.sv
am_gmx_formal_chk.sv
am_gmx_formal_bind.sv
am_gmx_formal.sv
