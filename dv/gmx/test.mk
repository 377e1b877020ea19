TESTS += test-gmx-mixed test-gmx-flex80 test-gmx-cmrange test-gdm-bank
TESTS += test-gdm-reset test-gdm-bank-ais test-gdm-realign test-gmx-carrier test-gdm-recover
TESTS += test-gdm-slip test-gdm-relock test-gmx-start test-gdm-jckeep
TESTS += test-gdm-failgate test-gdm-los79 test-gdm-restart test-gdm-bank-rewrite test-gmx-idle
TESTS += test-gdm-losfreeze test-gdm-jcfix test-gdm-jcdouble test-gdm-jcoof test-gdm-jcfec
TESTS += test-gmx-settle test-gmx-carrier-change
SIM_BUILDS += sim-gmx

GMX_SIM := tb_gmx -f dv/gmx/tb_gmx.f

.PHONY: sim-gmx test-gmx-mixed test-gmx-flex80 test-gmx-cmrange test-gdm-bank test-gdm-reset test-gdm-bank-ais
.PHONY: test-gdm-realign test-gmx-carrier test-gdm-recover test-gdm-slip test-gdm-relock test-gmx-start
.PHONY: test-gdm-jckeep test-gdm-failgate test-gdm-los79 test-gdm-restart test-gdm-bank-rewrite
.PHONY: test-gmx-idle test-gdm-losfreeze test-gdm-jcfix test-gdm-jcdouble test-gdm-jcoof test-gdm-jcfec
.PHONY: test-gmx-settle test-gmx-carrier-change
sim-gmx:
	@VSIM_BUILD_ONLY=1 scripts/vsim sim-gmx $(GMX_SIM)

test-gmx-mixed: sim-gmx
	@scripts/vsim gmx-mixed $(GMX_SIM) -- +test=mixed
test-gmx-flex80: sim-gmx
	@scripts/vsim gmx-flex80 $(GMX_SIM) -- +test=flex80
test-gmx-cmrange: sim-gmx
	@scripts/vsim gmx-cmrange $(GMX_SIM) -- +test=cmrange
test-gdm-bank: sim-gmx
	@scripts/vsim gdm-bank $(GMX_SIM) -- +test=bank
test-gdm-reset: sim-gmx
	@scripts/vsim gdm-reset $(GMX_SIM) -- +test=gdm_reset
test-gdm-bank-rewrite: sim-gmx
	@scripts/vsim gdm-bank-rewrite $(GMX_SIM) -- +test=bank_rewrite
test-gdm-bank-ais: sim-gmx
	@scripts/vsim gdm-bank-ais $(GMX_SIM) -- +test=bank_ais
test-gdm-realign: sim-gmx
	@scripts/vsim gdm-realign $(GMX_SIM) -- +test=gdm_realign
test-gmx-carrier: sim-gmx
	@scripts/vsim gmx-carrier $(GMX_SIM) -- +test=carrier
test-gmx-carrier-change: sim-gmx
	@scripts/vsim gmx-carrier-change $(GMX_SIM) -- +test=carrier_change
test-gdm-recover: sim-gmx
	@scripts/vsim gdm-recover $(GMX_SIM) -- +test=gdm_recover
test-gdm-slip: sim-gmx
	@scripts/vsim gdm-slip $(GMX_SIM) -- +test=gdm_slip
test-gdm-relock: sim-gmx
	@scripts/vsim gdm-relock $(GMX_SIM) -- +test=gdm_relock
test-gmx-idle: sim-gmx
	@scripts/vsim gmx-idle $(GMX_SIM) -- +test=idle
test-gmx-settle: sim-gmx
	@scripts/vsim gmx-settle $(GMX_SIM) -- +test=settle
test-gmx-start: sim-gmx
	@scripts/vsim gmx-start $(GMX_SIM) -- +test=start
test-gdm-jckeep: sim-gmx
	@scripts/vsim gdm-jckeep $(GMX_SIM) -- +test=gdm_jckeep
test-gdm-failgate: sim-gmx
	@scripts/vsim gdm-failgate $(GMX_SIM) -- +test=gdm_failgate
test-gdm-los79: sim-gmx
	@scripts/vsim gdm-los79 $(GMX_SIM) -- +test=gdm_los79
test-gdm-restart: sim-gmx
	@scripts/vsim gdm-restart $(GMX_SIM) -- +test=gdm_restart
test-gdm-losfreeze: sim-gmx
	@scripts/vsim gdm-losfreeze $(GMX_SIM) -- +test=gdm_losfreeze
test-gdm-jcfix: sim-gmx
	@scripts/vsim gdm-jcfix $(GMX_SIM) -- +test=gdm_jcfix
test-gdm-jcdouble: sim-gmx
	@scripts/vsim gdm-jcdouble $(GMX_SIM) -- +test=gdm_jcdouble
test-gdm-jcoof: sim-gmx
	@scripts/vsim gdm-jcoof $(GMX_SIM) -- +test=gdm_jcoof
test-gdm-jcfec: sim-gmx
	@scripts/vsim gdm-jcfec $(GMX_SIM) -- +test=gdm_jcfec
