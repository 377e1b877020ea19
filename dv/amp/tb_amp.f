-f rtl/am_amp.f
dv/amp/am_amp_chk.sv
dv/amp/am_amp_mux_chk.sv
dv/amp/tb_amp.sv
