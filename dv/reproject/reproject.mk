# reprojection engine testbench builds and cases

RP_MAKEFILE := $(lastword $(MAKEFILE_LIST))
RP_BUILDS := ppc4_r32_w1920 ppc2_r32_w1920 ppc4_r16_w720 ppc4_r64_w2560_h1600
RP_BUILD_ROOT := $(or $(BUILD),build)
RP_SIM_DIR := $(RP_BUILD_ROOT)/reproject/sim
RP_CASE_OUT := $(RP_BUILD_ROOT)/reproject/cases
RP_CASE_DIR := dv/tests/cases/reproject
RP_SOURCES := $(wildcard rtl/common/*.f rtl/common/*.sv rtl/reproject/*.f rtl/reproject/*.sv) \
	dv/reproject/tb/tb.f $(wildcard dv/reproject/tb/*.sv)
RP_MODEL := $(wildcard dv/reproject/model/*.py)

# full-frame cases start first so that a parallel run ends with the short ones
RP_ALL_CASES := $(sort $(basename $(notdir $(wildcard $(RP_CASE_DIR)/*.json))))
RP_LONG_CASES := $(sort $(basename $(notdir $(shell grep -lE '"long" *: *true' \
	$(wildcard $(RP_CASE_DIR)/*.json) /dev/null))))
RP_CASES := $(filter $(RP_ALL_CASES),$(RP_LONG_CASES)) $(filter-out $(RP_LONG_CASES),$(RP_ALL_CASES))

RP_VERILATOR ?= verilator
RP_PYTHON ?= $(if $(wildcard $(PYTHON)),$(PYTHON),python3)
RP_JOBS ?= $(or $(JOBS),4)
RP_BUILD_JOBS ?= 2
RP_CASE_TIMEOUT ?= 3600
RP_CASE_BUILD ?= yes

RP_PARAMS_ppc4_r32_w1920 := -GPPC=4 -GRING_LINES=32 -GMAX_WIDTH=1920 -GMAX_HEIGHT=1200
RP_PARAMS_ppc2_r32_w1920 := -GPPC=2 -GRING_LINES=32 -GMAX_WIDTH=1920 -GMAX_HEIGHT=1200
RP_PARAMS_ppc4_r16_w720 := -GPPC=4 -GRING_LINES=16 -GMAX_WIDTH=720 -GMAX_HEIGHT=1200
RP_PARAMS_ppc4_r64_w2560_h1600 := -GPPC=4 -GRING_LINES=64 -GMAX_WIDTH=2560 -GMAX_HEIGHT=1600

# warnings are reported by make lint, so they do not stop a simulation build
RP_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
	--timescale 1ns/1ps -Wno-fatal -O2 --top-module tb_reproject

RP_SUBMAKE = $(MAKE) -s --no-print-directory -f $(RP_MAKEFILE) RP_PYTHON=$(RP_PYTHON)
# a sub-make takes its own jobs only where no jobserver is open
RP_PARALLEL = $(if $(findstring --jobserver,$(MAKEFLAGS)),,-j $(RP_JOBS))

.PHONY: rp-builds test-reproject
.PRECIOUS: $(RP_SIM_DIR)/%/Vtb_reproject

rp-builds: $(foreach build,$(RP_BUILDS),$(RP_SIM_DIR)/$(build)/Vtb_reproject)

$(RP_SIM_DIR)/%/Vtb_reproject: $(RP_SOURCES)
	@test -n "$(RP_PARAMS_$*)" || { echo "unknown reprojection build $*"; exit 1; }
	@mkdir -p $(RP_SIM_DIR)/$*
	$(RP_VERILATOR) $(RP_VFLAGS) $(RP_PARAMS_$*) -j $(RP_BUILD_JOBS) \
		--Mdir $(RP_SIM_DIR)/$* -o Vtb_reproject -f rtl/reproject/reproject.f \
		-f dv/reproject/tb/tb.f \
		> $(RP_SIM_DIR)/$*/build.log 2>&1 || { tail -n 30 $(RP_SIM_DIR)/$*/build.log; exit 1; }

# generate the case, build its binary, run it and keep the log and the verdict next to the
# generated files
case-rp-%: $(RP_CASE_DIR)/%.json $(RP_MODEL)
	@rm -rf $(RP_CASE_OUT)/$* && mkdir -p $(RP_CASE_OUT)/$*
	@echo "FAIL $*: did not finish" > $(RP_CASE_OUT)/$*/result
	@$(RP_PYTHON) dv/reproject/model/rp_gen_case.py $< $(RP_CASE_OUT)/$* \
		> $(RP_CASE_OUT)/$*/gen.log 2>&1 || \
		{ tail -n 20 $(RP_CASE_OUT)/$*/gen.log; echo "FAIL $*: case generation failed" | \
		tee $(RP_CASE_OUT)/$*/result; exit 1; }
	@build=$$(sed -n 's/^+build=//p' $(RP_CASE_OUT)/$*/args.txt); \
	seed=$$(sed -n 's/^+seed=//p' $(RP_CASE_OUT)/$*/args.txt); \
	verdict() { echo "$$1" | tee $(RP_CASE_OUT)/$*/result; }; \
	test -n "$$build" && test -n "$$seed" || { verdict "FAIL $*: no build or seed in args.txt"; exit 1; }; \
	if [ "$(RP_CASE_BUILD)" = no ]; then test -x $(RP_SIM_DIR)/$$build/Vtb_reproject; \
	else $(RP_SUBMAKE) $(RP_SIM_DIR)/$$build/Vtb_reproject; fi || \
		{ verdict "FAIL $*: build $$build failed"; exit 1; }; \
	start=$$(date +%s); \
	timeout $(RP_CASE_TIMEOUT) $(RP_SIM_DIR)/$$build/Vtb_reproject \
		$$(cat $(RP_CASE_OUT)/$*/args.txt $(RP_CASE_OUT)/$*/expect.txt) \
		+case=$* +case_dir=$(RP_CASE_OUT)/$* \
		+verilator+rand+reset+2 +verilator+seed+$$seed \
		> $(RP_CASE_OUT)/$*/sim.log 2>&1; \
	rc=$$?; \
	echo "simulation $$(( $$(date +%s) - start )) s" >> $(RP_CASE_OUT)/$*/sim.log; \
	result=$$(grep -E '^(PASS|FAIL) ' $(RP_CASE_OUT)/$*/sim.log | tail -n 1); \
	if [ $$rc -eq 0 ] && [ "$$result" = "PASS $*" ]; then verdict "$$result"; exit 0; fi; \
	grep -E '^mismatch|%(Error|Fatal)' $(RP_CASE_OUT)/$*/sim.log | head -n 5; \
	case "$$result" in \
	FAIL*) verdict "$$result" ;; \
	*) stop=$$(grep -m 1 -E '%(Error|Fatal)' $(RP_CASE_OUT)/$*/sim.log | cut -c 1-200); \
	   if [ $$rc -eq 124 ]; then verdict "FAIL $*: time-out after $(RP_CASE_TIMEOUT) s"; \
	   elif [ -n "$$stop" ]; then verdict "FAIL $*: simulator stopped, $$stop"; \
	   else verdict "FAIL $*: simulator exited with code $$rc"; fi ;; \
	esac; \
	exit 1

# every binary is built before the cases start, and the parallel cases only use them, because
# two runs that found a source newer than a binary would otherwise both rebuild it; a build that
# fails leaves its cases to fail on their own
test-reproject:
	@mkdir -p $(RP_CASE_OUT)
	@$(RP_PYTHON) dv/reproject/model/rp_selftest.py > $(RP_CASE_OUT)/model_selftest.log 2>&1 && \
		echo "PASS model_selftest" > $(RP_CASE_OUT)/model_selftest.result || \
		echo "FAIL model_selftest: $$(tail -n 1 $(RP_CASE_OUT)/model_selftest.log)" | \
		tee $(RP_CASE_OUT)/model_selftest.result
	@$(RP_SUBMAKE) -k $(RP_PARALLEL) rp-builds || echo "FAIL: a reprojection testbench build failed"
	@$(RP_SUBMAKE) -k $(RP_PARALLEL) RP_CASE_BUILD=no $(addprefix case-rp-,$(RP_CASES)) || true
	@passed=0; failed=0; failures=""; \
	for name in model_selftest $(RP_CASES); do \
		if [ $$name = model_selftest ]; then result=$$(cat $(RP_CASE_OUT)/model_selftest.result); \
		else result=$$(cat $(RP_CASE_OUT)/$$name/result 2>/dev/null); fi; \
		case "$$result" in \
		"PASS $$name") passed=$$((passed + 1)) ;; \
		*) failed=$$((failed + 1)); failures="$$failures $$name" ;; \
		esac; \
	done; \
	if [ -n "$$failures" ]; then echo "failed:$$failures"; fi; \
	if [ -z "$(RP_CASES)" ]; then echo "no cases in $(RP_CASE_DIR)"; failed=$$((failed + 1)); fi; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
