rtl/common/am_pkg.sv
rtl/common/am_ram_sp.sv
rtl/snc/am_snc_eval.sv
rtl/snc/am_snc.sv
