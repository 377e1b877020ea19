TESTS += test-fecd

FECD_VECTORS := $(BUILD)/fecd
# The decoder expands to large C++, so it is compiled without optimisation to keep the build short.
FECD_VSIM_ARGS := -f dv/fecd/am_fecd_test.f -CFLAGS -O0

.PHONY: test-fecd test-fecd-soak

test-fecd:
	python3 dv/fecd/gen_vectors.py --suite ci --frames 64 --correct-frames 40 --seed 1 \
	  --out $(FECD_VECTORS)/ci > /dev/null
	VSIM_SHARED=fecd scripts/vsim fecd am_fecd_tb $(FECD_VSIM_ARGS) -- \
	  +vectors=$(FECD_VECTORS)/ci +scenario=ci +correct_frames=40

test-fecd-soak:
	python3 dv/fecd/gen_vectors.py --suite soak --frames 400 --seed 7 \
	  --out $(FECD_VECTORS)/soak > /dev/null
	VSIM_SHARED=fecd scripts/vsim fecd-soak am_fecd_tb $(FECD_VSIM_ARGS) -- \
	  +vectors=$(FECD_VECTORS)/soak +scenario=soak
