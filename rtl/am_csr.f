rtl/common/am_pkg.sv
rtl/common/am_ram_sp.sv
rtl/common/am_cnt_sram.sv
rtl/csr/am_csr_pkg.sv
rtl/csr/am_csr_counters.sv
rtl/csr/am_csr_tables.sv
rtl/csr/am_csr_ports.sv
rtl/csr/am_csr_read.sv
rtl/csr/am_csr.sv
