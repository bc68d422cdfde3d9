# top-level testbench builds and cases

DV_BUILDS := ppc4_i3 ppc4_i1 ppc2_i3 ppc4_i2 ppc2_i4 ppc4_i4 ppc4_i1_f4 ppc2_i1_f8
DV_BUILD_ROOT := $(or $(BUILD),build)
DV_SIM_DIR := $(DV_BUILD_ROOT)/sim
DV_CASE_OUT := $(DV_BUILD_ROOT)/cases
DV_SOURCES := $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv rtl/*/*/*.sv) dv/tb/tb.f $(wildcard dv/tb/*.sv)
DV_MODEL := $(wildcard dv/model/*.py)

# the longest cases start first so that a parallel run ends with the short ones
DV_LONG_CASES := full_2560 edge_last_store_word free_phase scan_120hz edge_overrun_saturation \
	stress_sizes_ppc2 sweep_720_ppc4_i2 stress_coherent_refresh stress_resets stress_window_commits \
	stress_random_start_ppc2
DV_ALL_CASES := $(sort $(basename $(notdir $(wildcard dv/tests/cases/*.json))))
DV_CASES := $(filter $(DV_ALL_CASES),$(DV_LONG_CASES)) $(filter-out $(DV_LONG_CASES),$(DV_ALL_CASES))

VERILATOR ?= verilator
DV_PYTHON ?= $(if $(wildcard $(PYTHON)),$(PYTHON),python3)
DV_BUILD_JOBS ?= 2
# -O1 compiles in about 60% of the time of Verilator's default -Os, and the cases run about 10%
# slower
DV_OPT_FAST ?= -O1
DV_CASE_TIMEOUT ?= 3600
DV_COVERAGE ?= yes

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

# Warnings are reported by make lint, so they do not stop a simulation build. Verilator only
# writes the C++, and the compile is a sub-make so that it takes its jobs from the jobserver.
DV_VFLAGS := --cc --exe --main --timing --assert --x-initial unique --x-assign unique \
	--timescale 1ns/1ps -Wno-fatal -O2 --top-module tb_gfbc
DV_COV_VFLAGS := --coverage-line --coverage-user

# The cases run on the builds with coverage counters, so that make coverage merges the files of
# the make test run. The plain builds serve the register check and the planted faults.
DV_COV_DIR := $(DV_BUILD_ROOT)/cov
DV_RUN_DIR := $(if $(filter yes,$(DV_COVERAGE)),$(DV_COV_DIR),$(DV_SIM_DIR))
DV_BINARIES := $(foreach dir,$(DV_SIM_DIR) $(DV_COV_DIR),$(DV_BUILDS:%=$(dir)/%/Vtb_gfbc))

# build of each case, ppc4_i1 where the case names none (as in gen_case.py)
DV_CASE_BUILDS := $(shell grep -o '"build": *"[^"]*"' /dev/null dv/tests/cases/*.json | \
	sed -e 's|.*/||' -e 's|\.json:"build": *"|:|' -e 's|"$$||')
dv_case_build = $(or $(patsubst $1:%,%,$(filter $1:%,$(DV_CASE_BUILDS))),ppc4_i1)
DV_RESULTS := $(DV_CASES:%=$(DV_CASE_OUT)/%/result)

.PHONY: dv-builds test-top latency-per-iteration
.PRECIOUS: $(DV_BINARIES) $(DV_CASE_OUT)/%/args.txt

dv-builds: $(DV_BUILDS:%=$(DV_RUN_DIR)/%/Vtb_gfbc)

$(DV_BINARIES): $(DV_SOURCES)
	@test -n "$(DV_PARAMS_$(notdir $(@D)))" || { echo "unknown build $(notdir $(@D))"; exit 1; }
	@mkdir -p $(@D)
	@$(VERILATOR) $(DV_VFLAGS) $(if $(filter $(DV_COV_DIR)/%,$@),$(DV_COV_VFLAGS)) \
		$(DV_PARAMS_COMMON) $(DV_PARAMS_$(notdir $(@D))) --output-groups $(DV_BUILD_JOBS) \
		--Mdir $(@D) -o Vtb_gfbc -f rtl/gfbc.f -f dv/tb/tb.f > $(@D)/build.log 2>&1 || \
		{ tail -n 30 $(@D)/build.log; exit 1; }
	@$(MAKE) --no-print-directory -C $(@D) -f Vtb_gfbc.mk OPT_FAST=$(DV_OPT_FAST) \
		>> $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

# the case is generated while its binary builds
$(DV_CASE_OUT)/%/args.txt: dv/tests/cases/%.json $(DV_MODEL)
	@rm -rf $(@D) && mkdir -p $(@D)
	@$(DV_PYTHON) dv/model/gen_case.py $< $(@D) > $(@D)/gen.log 2>&1 || \
		{ rm -f $@; tail -n 20 $(@D)/gen.log; echo "FAIL $*: case generation failed"; exit 1; }

$(foreach name,$(DV_CASES),$(eval \
	$(DV_CASE_OUT)/$(name)/result: $(DV_RUN_DIR)/$(call dv_case_build,$(name))/Vtb_gfbc))

# run the case and keep the log and the verdict next to the generated files, with the coverage
# file of a passed run on a coverage build
$(DV_CASE_OUT)/%/result: $(DV_CASE_OUT)/%/args.txt
	@rm -f $(@D)/sim.log $(@D)/run.dat $(@D)/coverage.dat
	@echo "FAIL $*: did not finish" > $@
	@build=$$(sed -n 's/^+build=//p' $<); \
	seed=$$(sed -n 's/^+seed=//p' $<); \
	verdict() { echo "$$1" | tee $@; }; \
	binary=$(DV_RUN_DIR)/$$build/Vtb_gfbc; \
	test -n "$$build" && test -n "$$seed" || { verdict "FAIL $*: no build or seed in args.txt"; exit 1; }; \
	test -x $$binary || { verdict "FAIL $*: no binary of build $$build"; exit 1; }; \
	start=$$(date +%s); \
	timeout $(DV_CASE_TIMEOUT) $$binary \
		$$(cat $< $(@D)/expect.txt) +case=$* +case_dir=$(@D) \
		+verilator+rand+reset+2 +verilator+seed+$$seed \
		$(if $(filter yes,$(DV_COVERAGE)),+verilator+coverage+file+$(@D)/run.dat) \
		> $(@D)/sim.log 2>&1; \
	rc=$$?; \
	echo "simulation $$(( $$(date +%s) - start )) s" >> $(@D)/sim.log; \
	result=$$(grep -E '^(PASS|FAIL) ' $(@D)/sim.log | tail -n 1); \
	if [ $$rc -eq 0 ] && [ "$$result" = "PASS $*" ]; then \
		$(if $(filter yes,$(DV_COVERAGE)),test -s $(@D)/run.dat && \
			mv $(@D)/run.dat $(@D)/coverage.dat || { verdict "FAIL $*: no coverage file"; exit 1; };) \
		verdict "$$result"; exit 0; \
	fi; \
	grep -E '%(Error|Fatal)' $(@D)/sim.log | head -n 5; \
	case "$$result" in \
	FAIL*) verdict "$$result" ;; \
	*) if [ $$rc -eq 124 ]; then verdict "FAIL $*: time-out after $(DV_CASE_TIMEOUT) s"; \
	   else verdict "FAIL $*: simulator exited with code $$rc"; fi ;; \
	esac; \
	exit 1

# one case, run again even when its verdict is newer than its sources
case-%:
	@rm -f $(DV_CASE_OUT)/$*/result
	@$(MAKE) -s --no-print-directory $(PARALLEL) $(DV_CASE_OUT)/$*/result || \
		{ test -x $(DV_RUN_DIR)/$(call dv_case_build,$*)/Vtb_gfbc || \
		echo "FAIL $*: build $(call dv_case_build,$*) failed"; exit 1; }

# Every case runs again. A case starts as soon as its own binary is built, in the order of
# DV_CASES, so the long cases and their builds come first.
test-top:
	@rm -f $(DV_RESULTS)
	@$(MAKE) -s --no-print-directory -k $(PARALLEL) $(DV_RESULTS) || true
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
