rtl/common/am_pkg.sv
rtl/amp/am_amp_tbl.sv
rtl/amp/am_amp_mux.sv
rtl/amp/am_amp_dmx.sv
rtl/amp/am_amp.sv
