rtl/common/am_pkg.sv
rtl/common/am_place.sv
rtl/common/am_lo_delin.sv
rtl/amp/am_amp_tbl.sv
rtl/amp/am_amp_owner.sv
rtl/amp/am_amp_asm.sv
rtl/amp/am_amp_queue.sv
rtl/amp/am_amp_mux.sv
rtl/amp/am_amp_dmx.sv
rtl/amp/am_amp.sv
