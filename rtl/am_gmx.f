rtl/common/am_pkg.sv
rtl/common/am_place.sv
rtl/gmx/am_gmx_tbl.sv
rtl/gmx/am_gmx_cm.sv
rtl/gmx/am_gmx.sv
