# top-level testbench builds and cases

DV_BUILDS := ppc4_i3 ppc4_i1 ppc2_i3 ppc4_i2 ppc2_i4 ppc4_i4 ppc4_i1_f4 ppc2_i1_f8
DV_BUILD_ROOT := $(or $(BUILD),build)
DV_SIM_DIR := $(DV_BUILD_ROOT)/sim
DV_CASE_OUT := $(DV_BUILD_ROOT)/cases
DV_SOURCES := $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv rtl/*/*/*.sv) dv/tb/tb.f $(wildcard dv/tb/*.sv)
DV_MODEL := $(wildcard dv/model/*.py)

# the longest cases start first so that a parallel run ends with the short ones
DV_LONG_CASES := full_2560 scan_120hz free_phase sweep_720_ppc4_i2 edge_last_store_word \
	edge_overrun_saturation stress_random_start_ppc2
DV_ALL_CASES := $(sort $(basename $(notdir $(wildcard dv/tests/cases/*.json))))
DV_CASES := $(filter $(DV_ALL_CASES),$(DV_LONG_CASES)) $(filter-out $(DV_LONG_CASES),$(DV_ALL_CASES))

VERILATOR ?= verilator
DV_PYTHON ?= $(if $(wildcard $(PYTHON)),$(PYTHON),python3)
DV_JOBS ?= $(or $(JOBS),4)
DV_BUILD_JOBS ?= 2
DV_CASE_TIMEOUT ?= 3600
DV_CASE_BUILD ?= yes

DV_PARAMS_ppc4_i3 := -GPPC=4 -GITERS=3 -GMAX_WIDTH=1920 -GMAX_HEIGHT=1200
DV_PARAMS_ppc4_i1 := -GPPC=4 -GITERS=1 -GMAX_WIDTH=1920 -GMAX_HEIGHT=1200
DV_PARAMS_ppc2_i3 := -GPPC=2 -GITERS=3 -GMAX_WIDTH=1920 -GMAX_HEIGHT=1200
DV_PARAMS_ppc4_i2 := -GPPC=4 -GITERS=2 -GMAX_WIDTH=720 -GMAX_HEIGHT=1600
DV_PARAMS_ppc2_i4 := -GPPC=2 -GITERS=4 -GMAX_WIDTH=2560 -GMAX_HEIGHT=1600
DV_PARAMS_ppc4_i4 := -GPPC=4 -GITERS=4 -GMAX_WIDTH=2560 -GMAX_HEIGHT=1600
DV_PARAMS_ppc4_i1_f4 := -GPPC=4 -GITERS=1 -GMAX_WIDTH=720 -GMAX_HEIGHT=1200 -GFIFO_DEPTH=4
DV_PARAMS_ppc2_i1_f8 := -GPPC=2 -GITERS=1 -GMAX_WIDTH=720 -GMAX_HEIGHT=1200 -GFIFO_DEPTH=8
DV_PARAMS_COMMON := -GFIFO_DEPTH=16

# cases whose maximum write latency is compared from one Lloyd stage count to the next
DV_LATENCY_CASES := latency_i1 latency_i2 latency_i3 latency_i4
DV_LATENCY_STEP := 16

# warnings are reported by make lint, so they do not stop a simulation build
DV_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
	--timescale 1ns/1ps -Wno-fatal -O2 --top-module tb_gfbc

.PHONY: dv-builds test-top latency-per-iteration
.PRECIOUS: $(DV_SIM_DIR)/%/Vtb_gfbc

dv-builds: $(foreach build,$(DV_BUILDS),$(DV_SIM_DIR)/$(build)/Vtb_gfbc)

$(DV_SIM_DIR)/%/Vtb_gfbc: $(DV_SOURCES)
	@test -n "$(DV_PARAMS_$*)" || { echo "unknown build $*"; exit 1; }
	@mkdir -p $(DV_SIM_DIR)/$*
	$(VERILATOR) $(DV_VFLAGS) $(DV_PARAMS_COMMON) $(DV_PARAMS_$*) -j $(DV_BUILD_JOBS) \
		--Mdir $(DV_SIM_DIR)/$* -o Vtb_gfbc -f rtl/gfbc.f -f dv/tb/tb.f \
		> $(DV_SIM_DIR)/$*/build.log 2>&1 || { tail -n 30 $(DV_SIM_DIR)/$*/build.log; exit 1; }

# generate the case, build its binary, run it and keep the log and the verdict next to the
# generated files
case-%: dv/tests/cases/%.json $(DV_MODEL)
	@rm -rf $(DV_CASE_OUT)/$* && mkdir -p $(DV_CASE_OUT)/$*
	@echo "FAIL $*: did not finish" > $(DV_CASE_OUT)/$*/result
	@$(DV_PYTHON) dv/model/gen_case.py $< $(DV_CASE_OUT)/$* > $(DV_CASE_OUT)/$*/gen.log 2>&1 || \
		{ tail -n 20 $(DV_CASE_OUT)/$*/gen.log; echo "FAIL $*: case generation failed" | \
		tee $(DV_CASE_OUT)/$*/result; exit 1; }
	@build=$$(sed -n 's/^+build=//p' $(DV_CASE_OUT)/$*/args.txt); \
	seed=$$(sed -n 's/^+seed=//p' $(DV_CASE_OUT)/$*/args.txt); \
	verdict() { echo "$$1" | tee $(DV_CASE_OUT)/$*/result; }; \
	test -n "$$build" && test -n "$$seed" || { verdict "FAIL $*: no build or seed in args.txt"; exit 1; }; \
	if [ "$(DV_CASE_BUILD)" = no ]; then test -x $(DV_SIM_DIR)/$$build/Vtb_gfbc; \
	else $(MAKE) -s --no-print-directory $(DV_SIM_DIR)/$$build/Vtb_gfbc; fi || \
		{ verdict "FAIL $*: build $$build failed"; exit 1; }; \
	start=$$(date +%s); \
	timeout $(DV_CASE_TIMEOUT) $(DV_SIM_DIR)/$$build/Vtb_gfbc \
		$$(cat $(DV_CASE_OUT)/$*/args.txt $(DV_CASE_OUT)/$*/expect.txt) \
		+case=$* +case_dir=$(DV_CASE_OUT)/$* \
		+verilator+rand+reset+2 +verilator+seed+$$seed \
		> $(DV_CASE_OUT)/$*/sim.log 2>&1; \
	rc=$$?; \
	echo "simulation $$(( $$(date +%s) - start )) s" >> $(DV_CASE_OUT)/$*/sim.log; \
	result=$$(grep -E '^(PASS|FAIL) ' $(DV_CASE_OUT)/$*/sim.log | tail -n 1); \
	if [ $$rc -eq 0 ] && [ "$$result" = "PASS $*" ]; then verdict "$$result"; exit 0; fi; \
	grep -E '%(Error|Fatal)' $(DV_CASE_OUT)/$*/sim.log | head -n 5; \
	case "$$result" in \
	FAIL*) verdict "$$result" ;; \
	*) if [ $$rc -eq 124 ]; then verdict "FAIL $*: time-out after $(DV_CASE_TIMEOUT) s"; \
	   else verdict "FAIL $*: simulator exited with code $$rc"; fi ;; \
	esac; \
	exit 1

# every binary is built before the cases start, and the parallel cases only use them, because
# two runs that found a source newer than a binary would otherwise both rebuild it
test-top:
	@$(MAKE) -s --no-print-directory -j $(DV_JOBS) dv-builds || { echo "FAIL: testbench build"; exit 1; }
	@$(MAKE) -s --no-print-directory -k -j $(DV_JOBS) DV_CASE_BUILD=no $(addprefix case-,$(DV_CASES)) || true
	@passed=0; failed=0; failures=""; \
	for name in $(DV_CASES) latency_per_iteration; do \
		if [ $$name = latency_per_iteration ]; then \
			$(MAKE) -s --no-print-directory latency-per-iteration > $(DV_CASE_OUT)/latency.txt 2>&1; \
			result=$$(tail -n 1 $(DV_CASE_OUT)/latency.txt); echo "$$result"; \
		else result=$$(cat $(DV_CASE_OUT)/$$name/result 2>/dev/null); fi; \
		case "$$result" in \
		"PASS $$name"*) passed=$$((passed + 1)) ;; \
		*) failed=$$((failed + 1)); failures="$$failures $$name" ;; \
		esac; \
	done; \
	if [ -n "$$failures" ]; then echo "failed:$$failures"; fi; \
	if [ -z "$(DV_CASES)" ]; then echo "no cases in dv/tests/cases"; failed=$$((failed + 1)); fi; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# maximum write latency of the latency cases, at most DV_LATENCY_STEP more per added stage
latency-per-iteration:
	@previous=""; figures=""; \
	for name in $(DV_LATENCY_CASES); do \
		log=$(DV_CASE_OUT)/$$name/sim.log; \
		line=$$(grep -E '^latency rule: iters [0-9]+ base [0-9]+ max [0-9]+ ' $$log 2>/dev/null | tail -n 1); \
		if [ -z "$$line" ] || ! grep -qx "PASS $$name" $$log; then \
			echo "FAIL latency_per_iteration: no latency figure from $$name"; exit 1; fi; \
		iters=$$(echo "$$line" | sed -E 's/^latency rule: iters ([0-9]+) .*/\1/'); \
		latency=$$(echo "$$line" | sed -E 's/.* max ([0-9]+) .*/\1/'); \
		figures="$$figures, $$latency at $$iters"; \
		if [ -n "$$previous" ] && [ $$iters -ne $$((previous_iters + 1)) ]; then \
			echo "FAIL latency_per_iteration: $$name has $$iters stages after $$previous_iters"; exit 1; fi; \
		if [ -n "$$previous" ] && [ $$((latency - previous)) -gt $(DV_LATENCY_STEP) ]; then \
			echo "FAIL latency_per_iteration: $$latency clocks at $$iters stages," \
				"$$((latency - previous)) more than one stage fewer (limit $(DV_LATENCY_STEP))"; exit 1; fi; \
		previous=$$latency; previous_iters=$$iters; \
	done; \
	echo "PASS latency_per_iteration: maximum write latency$${figures#,} stages"
