TESTS += test-gmx-mixed test-gmx-flex80 test-gmx-cmrange test-gdm-bank

.PHONY: test-gmx-mixed test-gmx-flex80 test-gmx-cmrange test-gdm-bank
test-gmx-mixed:
	@scripts/vsim gmx tb_gmx -f dv/gmx/tb_gmx.f -- +test=mixed
test-gmx-flex80:
	@scripts/vsim gmx tb_gmx -f dv/gmx/tb_gmx.f -- +test=flex80
test-gmx-cmrange:
	@scripts/vsim gmx tb_gmx -f dv/gmx/tb_gmx.f -- +test=cmrange
test-gdm-bank:
	@scripts/vsim gmx tb_gmx -f dv/gmx/tb_gmx.f -- +test=bank
