-f rtl/am_fecd.f
rtl/sim/fakeram7_64x256.sv
rtl/sim/fakeram7_256x256.sv
dv/fecd/am_fecd_chk.sv
dv/fecd/am_fecd_tb.sv
