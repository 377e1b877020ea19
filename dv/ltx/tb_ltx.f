rtl/common/am_pkg.sv
rtl/ltx/am_ltx_fifo.sv
rtl/ltx/am_ltx_rsenc.sv
rtl/ltx/am_ltx_scr.sv
rtl/ltx/am_ltx.sv
rtl/ltx/am_ltx_chk.sv
dv/ltx/ltx_tb_pkg.sv
dv/ltx/tb_ltx.sv
