TESTS += test-gmx-mixed test-gmx-flex80 test-gmx-cmrange test-gdm-bank

.PHONY: test-gmx-mixed test-gmx-flex80 test-gmx-cmrange test-gdm-bank
test-gmx-mixed:
	@VSIM_SHARED=gmx scripts/vsim gmx-mixed tb_gmx -f dv/gmx/tb_gmx.f -- +test=mixed
test-gmx-flex80:
	@VSIM_SHARED=gmx scripts/vsim gmx-flex80 tb_gmx -f dv/gmx/tb_gmx.f -- +test=flex80
test-gmx-cmrange:
	@VSIM_SHARED=gmx scripts/vsim gmx-cmrange tb_gmx -f dv/gmx/tb_gmx.f -- +test=cmrange
test-gdm-bank:
	@VSIM_SHARED=gmx scripts/vsim gdm-bank tb_gmx -f dv/gmx/tb_gmx.f -- +test=bank
