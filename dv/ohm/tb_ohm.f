-f rtl/am_ohm.f
dv/ohm/am_ohm_chk.sv
dv/ohm/ohm_tb_pkg.sv
dv/ohm/tb_ohm.sv
