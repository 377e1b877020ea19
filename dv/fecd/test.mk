TESTS += test-fecd
SIM_BUILDS += sim-fecd

FECD_VECTORS := $(BUILD)/fecd
# The decoder expands to large C++, so it is compiled without optimisation to keep the build short.
FECD_SIM := am_fecd_tb -f dv/fecd/am_fecd_test.f -CFLAGS -O0

.PHONY: sim-fecd test-fecd test-fecd-soak
sim-fecd:
	@VSIM_BUILD_ONLY=1 scripts/vsim sim-fecd $(FECD_SIM)

test-fecd: sim-fecd
	python3 dv/fecd/gen_vectors.py --suite ci --frames 64 --correct-frames 40 --seed 1 \
	  --out $(FECD_VECTORS)/ci > /dev/null
	scripts/vsim fecd $(FECD_SIM) -- \
	  +vectors=$(FECD_VECTORS)/ci +scenario=ci +correct_frames=40

test-fecd-soak: sim-fecd
	python3 dv/fecd/gen_vectors.py --suite soak --frames 400 --seed 7 \
	  --out $(FECD_VECTORS)/soak > /dev/null
	scripts/vsim fecd-soak $(FECD_SIM) -- \
	  +vectors=$(FECD_VECTORS)/soak +scenario=soak
