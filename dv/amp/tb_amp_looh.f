-f rtl/am_looh.f
rtl/common/am_place.sv
rtl/common/am_lo_delin.sv
rtl/amp/am_amp_tbl.sv
rtl/amp/am_amp_owner.sv
rtl/amp/am_amp_asm.sv
rtl/amp/am_amp_queue.sv
rtl/amp/am_amp_mux.sv
rtl/amp/am_amp_dmx.sv
rtl/amp/am_amp.sv
rtl/sim/fakeram7_256x256.sv
dv/amp/am_amp_chk.sv
dv/amp/am_amp_mux_chk.sv
dv/amp/tb_amp_looh.sv
