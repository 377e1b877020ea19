rtl/common/am_pkg.sv
rtl/lrx/am_lrx_hunt.sv
rtl/lrx/am_lrx_shift.sv
rtl/lrx/am_lrx_descramble.sv
rtl/lrx/am_lrx.sv
