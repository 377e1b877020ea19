TESTS += test-csr
SIM_BUILDS += sim-csr

CSR_SIM := tb_csr -f rtl/am_csr.f rtl/sim/fakeram7_256x256.sv dv/csr/am_csr_chk.sv \
  dv/csr/am_cnt_sram_chk.sv dv/csr/am_csr_counters_chk.sv \
  dv/csr/axil_if.sv dv/csr/axil_driver.sv dv/csr/csr_model.sv dv/csr/tb_csr.sv

.PHONY: sim-csr test-csr
sim-csr:
	@VSIM_BUILD_ONLY=1 scripts/vsim sim-csr $(CSR_SIM)

test-csr: sim-csr
	@scripts/vsim csr $(CSR_SIM)
