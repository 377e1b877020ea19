TESTS += test-csr

.PHONY: test-csr
test-csr:
	@scripts/vsim csr tb_csr -f rtl/am_csr.f dv/csr/am_csr_chk.sv dv/csr/axil_if.sv \
	  dv/csr/axil_driver.sv dv/csr/csr_model.sv dv/csr/tb_csr.sv
