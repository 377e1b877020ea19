rtl/common/am_pkg.sv
rtl/ltx/am_ltx_fifo.sv
rtl/ltx/am_ltx_rsenc.sv
rtl/ltx/am_ltx_scr.sv
rtl/ltx/am_ltx.sv
