# line, branch and cover point coverage of the top-level cases

COV_DIR := $(DV_BUILD_ROOT)/cov
COV_CASE_OUT := $(COV_DIR)/cases
COV_VFLAGS := $(DV_VFLAGS) --coverage-line --coverage-user
COV_RUNS ?= $(or $(JOBS),8)
# the six builds run side by side and share the jobs
COV_BUILD_JOBS ?= $(shell echo $$(( ($(or $(JOBS),6) + 5) / 6 )))
COV_TARGET ?= 90
VERILATOR_COVERAGE ?= verilator_coverage

.PHONY: coverage cov-builds cov-cases
.PRECIOUS: $(COV_DIR)/%/Vtb_gfbc

cov-builds: $(foreach build,$(DV_BUILDS),$(COV_DIR)/$(build)/Vtb_gfbc)

$(COV_DIR)/%/Vtb_gfbc: $(DV_SOURCES)
	@test -n "$(DV_PARAMS_$*)" || { echo "unknown build $*"; exit 1; }
	@mkdir -p $(COV_DIR)/$*
	$(VERILATOR) $(COV_VFLAGS) $(DV_PARAMS_COMMON) $(DV_PARAMS_$*) -j $(COV_BUILD_JOBS) \
		--Mdir $(COV_DIR)/$* -o Vtb_gfbc -f rtl/gfbc.f -f dv/tb/tb.f \
		> $(COV_DIR)/$*/build.log 2>&1 || { tail -n 30 $(COV_DIR)/$*/build.log; exit 1; }

# a case counts only when it passes, so a failed run leaves no coverage file
$(COV_CASE_OUT)/%/coverage.dat: dv/tests/cases/%.json $(DV_MODEL)
	@rm -rf $(@D) && mkdir -p $(@D)
	@$(DV_PYTHON) dv/model/gen_case.py $< $(@D) > $(@D)/gen.log 2>&1 || \
		{ echo "FAIL $*: case generation failed"; exit 1; }
	@build=$$(sed -n 's/^+build=//p' $(@D)/args.txt); \
	seed=$$(sed -n 's/^+seed=//p' $(@D)/args.txt); \
	test -x $(COV_DIR)/$$build/Vtb_gfbc || { echo "FAIL $*: no coverage build $$build"; exit 1; }; \
	timeout $(DV_CASE_TIMEOUT) $(COV_DIR)/$$build/Vtb_gfbc \
		$$(cat $(@D)/args.txt $(@D)/expect.txt) +case=$* +case_dir=$(@D) \
		+verilator+rand+reset+2 +verilator+seed+$$seed \
		+verilator+coverage+file+$(@D)/run.dat > $(@D)/sim.log 2>&1; \
	rc=$$?; \
	if [ $$rc -eq 0 ] && grep -qx "PASS $*" $(@D)/sim.log && [ -s $(@D)/run.dat ]; then \
		mv $(@D)/run.dat $@; echo "PASS $*"; \
	else echo "FAIL $*: not counted, see $(@D)/sim.log"; exit 1; fi

cov-cases: $(foreach name,$(DV_CASES),$(COV_CASE_OUT)/$(name)/coverage.dat)

coverage: python
	@start=$$(date +%s); \
	$(MAKE) -f $(firstword $(MAKEFILE_LIST)) -s --no-print-directory \
		-j $(words $(DV_BUILDS)) cov-builds || exit 1; \
	rm -rf $(COV_CASE_OUT); \
	$(MAKE) -f $(firstword $(MAKEFILE_LIST)) -s --no-print-directory -k -j $(COV_RUNS) cov-cases; \
	cases_rc=$$?; \
	dats=$$(ls $(COV_CASE_OUT)/*/coverage.dat 2>/dev/null); \
	test -n "$$dats" || { echo "coverage: no case passed"; exit 1; }; \
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $$dats > /dev/null && \
	$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotated --annotate-min 1 \
		$(COV_DIR)/merged.dat > /dev/null || exit 1; \
	$(DV_PYTHON) dv/coverage/report.py --dat $(COV_DIR)/merged.dat \
		--exclusions dv/coverage/exclusions.txt --target $(COV_TARGET) \
		--uncovered $(COV_DIR)/uncovered.txt; \
	report_rc=$$?; \
	echo "coverage: $$(( $$(date +%s) - start )) s wall time"; \
	if [ $$cases_rc -ne 0 ]; then echo "coverage: failed cases are not counted"; fi; \
	test $$cases_rc -eq 0 && test $$report_rc -eq 0
