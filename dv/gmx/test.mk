TESTS += test-gmx-mixed test-gmx-flex80 test-gmx-cmrange test-gdm-bank
TESTS += test-gdm-reset test-gdm-bank-ais test-gdm-realign test-gmx-carrier

.PHONY: test-gmx-mixed test-gmx-flex80 test-gmx-cmrange test-gdm-bank test-gdm-reset test-gdm-bank-ais
.PHONY: test-gdm-realign test-gmx-carrier
test-gmx-mixed:
	@VSIM_SHARED=gmx scripts/vsim gmx-mixed tb_gmx -f dv/gmx/tb_gmx.f -- +test=mixed
test-gmx-flex80:
	@VSIM_SHARED=gmx scripts/vsim gmx-flex80 tb_gmx -f dv/gmx/tb_gmx.f -- +test=flex80
test-gmx-cmrange:
	@VSIM_SHARED=gmx scripts/vsim gmx-cmrange tb_gmx -f dv/gmx/tb_gmx.f -- +test=cmrange
test-gdm-bank:
	@VSIM_SHARED=gmx scripts/vsim gdm-bank tb_gmx -f dv/gmx/tb_gmx.f -- +test=bank
test-gdm-reset:
	@VSIM_SHARED=gmx scripts/vsim gdm-reset tb_gmx -f dv/gmx/tb_gmx.f -- +test=gdm_reset
test-gdm-bank-ais:
	@VSIM_SHARED=gmx scripts/vsim gdm-bank-ais tb_gmx -f dv/gmx/tb_gmx.f -- +test=bank_ais
test-gdm-realign:
	@VSIM_SHARED=gmx scripts/vsim gdm-realign tb_gmx -f dv/gmx/tb_gmx.f -- +test=gdm_realign
test-gmx-carrier:
	@VSIM_SHARED=gmx scripts/vsim gmx-carrier tb_gmx -f dv/gmx/tb_gmx.f -- +test=carrier
