rtl/common/am_pkg.sv
rtl/ohm/am_ohm_strip.sv
rtl/ohm/am_ohm_tti.sv
rtl/ohm/am_ohm_level.sv
rtl/ohm/am_ohm.sv
