rtl/common/am_pkg.sv
rtl/snc/am_snc_eval.sv
rtl/snc/am_snc.sv
