TESTS += test-amp-odu3-odu1 test-amp-odu3-mixed test-amp-stress

.PHONY: test-amp-odu3-odu1 test-amp-odu3-mixed test-amp-stress
test-amp-odu3-odu1:
	@scripts/vsim amp-odu3-odu1 tb_amp -f dv/amp/tb_amp.f -- +test=odu3_odu1
test-amp-odu3-mixed:
	@scripts/vsim amp-odu3-mixed tb_amp -f dv/amp/tb_amp.f -- +test=odu3_mixed
test-amp-stress:
	@scripts/vsim amp-stress tb_amp -f dv/amp/tb_amp.f -- +test=stress

TESTS += test-amp-reslot test-amp-loss test-amp-lck test-amp-tap

.PHONY: test-amp-reslot test-amp-loss test-amp-lck test-amp-tap
test-amp-reslot:
	@scripts/vsim amp-reslot tb_amp -f dv/amp/tb_amp.f -- +test=reslot
test-amp-loss:
	@scripts/vsim amp-loss tb_amp -f dv/amp/tb_amp.f -- +test=loss
test-amp-lck:
	@scripts/vsim amp-lck tb_amp -f dv/amp/tb_amp.f -- +test=lck
test-amp-tap:
	@scripts/vsim amp-tap tb_amp -f dv/amp/tb_amp.f -- +test=tap

TESTS += test-amp-looh-clean test-amp-looh-errors

.PHONY: test-amp-looh-clean test-amp-looh-errors
test-amp-looh-clean:
	@scripts/vsim amp-looh-clean tb_amp_looh -f dv/amp/tb_amp_looh.f -- +test=clean
test-amp-looh-errors:
	@scripts/vsim amp-looh-errors tb_amp_looh -f dv/amp/tb_amp_looh.f -- +test=errors

TESTS += test-amp-new-carrier

.PHONY: test-amp-new-carrier
test-amp-new-carrier:
	@scripts/vsim amp-new-carrier tb_amp -f dv/amp/tb_amp.f -- +test=new_carrier

TESTS += test-amp-new-carrier-jc

.PHONY: test-amp-new-carrier-jc
test-amp-new-carrier-jc:
	@scripts/vsim amp-new-carrier-jc tb_amp -f dv/amp/tb_amp.f -- +test=new_carrier_jc
