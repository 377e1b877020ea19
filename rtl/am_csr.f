rtl/common/am_pkg.sv
rtl/csr/am_csr_counters.sv
rtl/csr/am_csr.sv
