# unit testbench of the reprojection line ring and window fetch

RING_FETCH_MAKEFILE := $(lastword $(MAKEFILE_LIST))
RING_FETCH_BUILD := $(or $(BUILD),build)/reproject/unit/ring_fetch
RING_FETCH_CONFIGS := ppc4_r32 ppc4_r16 ppc2_r32 ppc2_r16 ppc4_r64_w2560
RING_FETCH_SEEDS := 1 2
RING_FETCH_TIMEOUT ?= 120
RING_FETCH_TB := dv/reproject/unit/tb_ring_fetch_pkg.sv dv/reproject/unit/tb_ring_fetch.sv
RING_FETCH_SOURCES := $(wildcard rtl/common/*.f rtl/common/*.sv rtl/common/macros/*.sv \
	rtl/reproject/*.f rtl/reproject/*.sv) $(RING_FETCH_TB)
RING_FETCH_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
	--timescale 1ns/1ps -Wno-fatal -O2 --top-module tb_ring_fetch

RING_FETCH_PARAMS_ppc4_r32 := -GPPC=4 -GRING_LINES=32
RING_FETCH_PARAMS_ppc4_r16 := -GPPC=4 -GRING_LINES=16
RING_FETCH_PARAMS_ppc2_r32 := -GPPC=2 -GRING_LINES=32
RING_FETCH_PARAMS_ppc2_r16 := -GPPC=2 -GRING_LINES=16
RING_FETCH_PARAMS_ppc4_r64_w2560 := -GPPC=4 -GRING_LINES=64 -GMAX_WIDTH=2560 -GMAX_HEIGHT=1600

.PHONY: test-ring-fetch
.PRECIOUS: $(RING_FETCH_BUILD)/%/Vtb_ring_fetch

$(RING_FETCH_BUILD)/%/Vtb_ring_fetch: $(RING_FETCH_SOURCES)
	@test -n "$(RING_FETCH_PARAMS_$*)" || { echo "unknown ring and fetch build $*"; exit 1; }
	@mkdir -p $(@D)
	verilator $(RING_FETCH_VFLAGS) $(RING_FETCH_PARAMS_$*) -j $(or $(JOBS),2) --Mdir $(@D) \
		-o Vtb_ring_fetch -f rtl/reproject/reproject.f $(RING_FETCH_TB) \
		> $(@D)/build.log 2>&1 || { grep -A 3 '%Error' $(@D)/build.log | head -n 30; exit 1; }

# a build that fails counts every seed of it as failed, so the totals always cover every run
test-ring-fetch:
	@passed=0; failed=0; \
	for config in $(RING_FETCH_CONFIGS); do \
		binary=$(RING_FETCH_BUILD)/$$config/Vtb_ring_fetch; \
		if ! $(MAKE) -s --no-print-directory -f $(RING_FETCH_MAKEFILE) BUILD=$(or $(BUILD),build) \
			$$binary; then \
			for seed in $(RING_FETCH_SEEDS); do \
				failed=$$((failed + 1)); echo "FAIL ring-fetch $$config seed $$seed: build failed"; \
			done; continue; \
		fi; \
		for seed in $(RING_FETCH_SEEDS); do \
			log=$(RING_FETCH_BUILD)/$$config/seed$$seed.log; \
			timeout $(RING_FETCH_TIMEOUT) $$binary +seed=$$seed +verilator+rand+reset+2 \
				+verilator+seed+$$seed > $$log 2>&1; \
			rc=$$?; \
			if [ $$rc -eq 0 ] && grep -q '^PASS tb_ring_fetch' $$log; then \
				passed=$$((passed + 1)); echo "PASS ring-fetch $$config seed $$seed"; \
			else \
				failed=$$((failed + 1)); \
				if [ $$rc -eq 124 ]; then reason="time-out after $(RING_FETCH_TIMEOUT) s"; \
				else reason="exit code $$rc"; fi; \
				echo "FAIL ring-fetch $$config seed $$seed: $$reason"; \
				grep -E '^ERROR|%Error|^FAIL' $$log | head -n 8; \
			fi; \
		done; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
