-f rtl/am_lrx.f
dv/lrx/am_lrx_chk.sv
dv/lrx/tb_lrx.sv
