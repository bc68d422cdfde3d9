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

RP_PARAMS_ppc4_r32_w1920 := -GPPC=4 -GRING_LINES=32 -GMAX_WIDTH=1920 -GMAX_HEIGHT=1200
RP_PARAMS_ppc2_r32_w1920 := -GPPC=2 -GRING_LINES=32 -GMAX_WIDTH=1920 -GMAX_HEIGHT=1200
RP_PARAMS_ppc4_r16_w720 := -GPPC=4 -GRING_LINES=16 -GMAX_WIDTH=720 -GMAX_HEIGHT=1200
RP_PARAMS_ppc4_r64_w2560_h1600 := -GPPC=4 -GRING_LINES=64 -GMAX_WIDTH=2560 -GMAX_HEIGHT=1600

# warnings are reported by make lint, so they do not stop a simulation build
RP_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
	--timescale 1ns/1ps -Wno-fatal -O2 --top-module tb_reproject

# The cases run on the builds with coverage counters, so that make coverage merges the files of
# the make test-reproject run. The plain builds serve the planted faults (RP_COVERAGE=no).
RP_COVERAGE ?= $(or $(DV_COVERAGE),yes)
RP_COV_DIR := $(RP_BUILD_ROOT)/reproject/cov
RP_COV_VFLAGS := --coverage-line --coverage-user
RP_RUN_DIR := $(if $(filter yes,$(RP_COVERAGE)),$(RP_COV_DIR),$(RP_SIM_DIR))
RP_BINARIES := $(foreach dir,$(RP_SIM_DIR) $(RP_COV_DIR),$(RP_BUILDS:%=$(dir)/%/Vtb_reproject))

# build of each case, ppc4_r32_w1920 where the case names none (as in rp_gen_case.py)
RP_CASE_BUILDS := $(shell grep -o '"build": *"[^"]*"' /dev/null $(RP_CASE_DIR)/*.json | \
	sed -e 's|.*/||' -e 's|\.json:"build": *"|:|' -e 's|"$$||')
rp_case_build = $(or $(patsubst $1:%,%,$(filter $1:%,$(RP_CASE_BUILDS))),ppc4_r32_w1920)
RP_RESULTS := $(RP_CASES:%=$(RP_CASE_OUT)/%/result)

RP_SUBMAKE = $(MAKE) -s --no-print-directory -f $(RP_MAKEFILE) RP_PYTHON=$(RP_PYTHON) \
	RP_COVERAGE=$(RP_COVERAGE)
# a sub-make takes its own jobs only where no jobserver is open
RP_PARALLEL = $(if $(findstring --jobserver,$(MAKEFLAGS)),,-j $(RP_JOBS))

.PHONY: rp-builds test-reproject
.PRECIOUS: $(RP_BINARIES) $(RP_CASE_OUT)/%/args.txt

rp-builds: $(RP_BUILDS:%=$(RP_RUN_DIR)/%/Vtb_reproject)

$(RP_BINARIES): $(RP_SOURCES)
	@test -n "$(RP_PARAMS_$(notdir $(@D)))" || { echo "unknown reprojection build $(notdir $(@D))"; exit 1; }
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	$(RP_VERILATOR) $(RP_VFLAGS) $(if $(filter $(RP_COV_DIR)/%,$@),$(RP_COV_VFLAGS)) \
		$(RP_PARAMS_$(notdir $(@D))) -j $(RP_BUILD_JOBS) \
		--Mdir $(@D) -o Vtb_reproject -f rtl/reproject/reproject.f \
		-f dv/reproject/tb/tb.f \
		> $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }; \
	echo "build $$(( $$(date +%s) - start )) s" >> $(@D)/build.log

# the case is generated while its binary builds
$(RP_CASE_OUT)/%/args.txt: $(RP_CASE_DIR)/%.json $(RP_MODEL)
	@rm -rf $(@D) && mkdir -p $(@D)
	@$(RP_PYTHON) dv/reproject/model/rp_gen_case.py $< $(@D) > $(@D)/gen.log 2>&1 || \
		{ rm -f $@; tail -n 20 $(@D)/gen.log; echo "FAIL $*: case generation failed" | \
		tee $(@D)/result; exit 1; }

$(foreach name,$(RP_CASES),$(eval \
	$(RP_CASE_OUT)/$(name)/result: $(RP_RUN_DIR)/$(call rp_case_build,$(name))/Vtb_reproject))

# run the case and keep the log and the verdict next to the generated files, with the coverage
# file of a passed run on a coverage build
$(RP_CASE_OUT)/%/result: $(RP_CASE_OUT)/%/args.txt
	@rm -f $(@D)/sim.log $(@D)/run.dat $(@D)/coverage.dat
	@echo "FAIL $*: did not finish" > $@
	@build=$$(sed -n 's/^+build=//p' $<); \
	seed=$$(sed -n 's/^+seed=//p' $<); \
	verdict() { echo "$$1" | tee $@; }; \
	binary=$(RP_RUN_DIR)/$$build/Vtb_reproject; \
	test -n "$$build" && test -n "$$seed" || { verdict "FAIL $*: no build or seed in args.txt"; exit 1; }; \
	test -x $$binary || { verdict "FAIL $*: no binary of build $$build"; exit 1; }; \
	start=$$(date +%s); \
	timeout $(RP_CASE_TIMEOUT) $$binary \
		$$(cat $< $(@D)/expect.txt) +case=$* +case_dir=$(@D) \
		+verilator+rand+reset+2 +verilator+seed+$$seed \
		$(if $(filter yes,$(RP_COVERAGE)),+verilator+coverage+file+$(@D)/run.dat) \
		> $(@D)/sim.log 2>&1; \
	rc=$$?; \
	echo "simulation $$(( $$(date +%s) - start )) s" >> $(@D)/sim.log; \
	result=$$(grep -E '^(PASS|FAIL) ' $(@D)/sim.log | tail -n 1); \
	if [ $$rc -eq 0 ] && [ "$$result" = "PASS $*" ]; then \
		$(if $(filter yes,$(RP_COVERAGE)),test -s $(@D)/run.dat && \
			mv $(@D)/run.dat $(@D)/coverage.dat || { verdict "FAIL $*: no coverage file"; exit 1; };) \
		verdict "$$result"; exit 0; \
	fi; \
	grep -E '^mismatch|%(Error|Fatal)' $(@D)/sim.log | head -n 5; \
	case "$$result" in \
	FAIL*) verdict "$$result" ;; \
	*) stop=$$(grep -m 1 -E '%(Error|Fatal)' $(@D)/sim.log | cut -c 1-200); \
	   if [ $$rc -eq 124 ]; then verdict "FAIL $*: time-out after $(RP_CASE_TIMEOUT) s"; \
	   elif [ -n "$$stop" ]; then verdict "FAIL $*: simulator stopped, $$stop"; \
	   else verdict "FAIL $*: simulator exited with code $$rc"; fi ;; \
	esac; \
	exit 1

# one case, run again even when its verdict is newer than its sources
case-rp-%: $(RP_CASE_DIR)/%.json
	@rm -f $(RP_CASE_OUT)/$*/result
	@$(RP_SUBMAKE) $(RP_PARALLEL) $(RP_CASE_OUT)/$*/result || \
		{ test -x $(RP_RUN_DIR)/$(call rp_case_build,$*)/Vtb_reproject || \
		echo "FAIL $*: build $(call rp_case_build,$*) failed"; exit 1; }

# Every case runs again. A case starts as soon as its own binary is built, in the order of
# RP_CASES, so the full-frame cases and their builds come first. A build that fails leaves its
# cases without a verdict, and they count as failed.
test-reproject:
	@mkdir -p $(RP_CASE_OUT)
	@$(RP_PYTHON) dv/reproject/model/rp_selftest.py > $(RP_CASE_OUT)/model_selftest.log 2>&1 && \
		echo "PASS model_selftest" > $(RP_CASE_OUT)/model_selftest.result || \
		echo "FAIL model_selftest: $$(tail -n 1 $(RP_CASE_OUT)/model_selftest.log)" | \
		tee $(RP_CASE_OUT)/model_selftest.result
	@rm -f $(RP_RESULTS)
	@$(RP_SUBMAKE) -k $(RP_PARALLEL) $(RP_RESULTS) || true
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
