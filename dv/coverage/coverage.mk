# line, branch and cover point coverage of the top-level cases

COV_DIR := $(DV_COV_DIR)
COV_TARGET ?= 90
VERILATOR_COVERAGE ?= verilator_coverage

.PHONY: coverage

# The cases of make test leave a coverage file beside each passed verdict. Make runs again only
# the cases whose verdict is missing or older than the case, the model or the binary, and a passed
# case without its coverage file.
coverage: python
	@start=$$(date +%s); \
	for name in $(DV_CASES); do \
		test -s $(DV_CASE_OUT)/$$name/coverage.dat || \
			grep -qv "^PASS " $(DV_CASE_OUT)/$$name/result 2>/dev/null || \
			rm -f $(DV_CASE_OUT)/$$name/result; \
	done; \
	$(MAKE) -s --no-print-directory -k $(PARALLEL) DV_COVERAGE=yes $(DV_RESULTS); \
	cases_rc=$$?; \
	dats=""; missing=""; \
	for name in $(DV_CASES); do \
		dat=$(DV_CASE_OUT)/$$name/coverage.dat; \
		if grep -qx "PASS $$name" $(DV_CASE_OUT)/$$name/result 2>/dev/null && [ -s $$dat ]; then \
			dats="$$dats $$dat"; else missing="$$missing $$name"; fi; \
	done; \
	test -n "$$dats" || { echo "coverage: no case passed"; exit 1; }; \
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $$dats > /dev/null && \
	$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotated --annotate-min 1 \
		$(COV_DIR)/merged.dat > /dev/null || exit 1; \
	$(DV_PYTHON) dv/coverage/report.py --dat $(COV_DIR)/merged.dat \
		--exclusions dv/coverage/exclusions.txt --target $(COV_TARGET) \
		--uncovered $(COV_DIR)/uncovered.txt; \
	report_rc=$$?; \
	echo "coverage: $$(( $$(date +%s) - start )) s wall time"; \
	if [ -n "$$missing" ]; then echo "coverage: failed or not run, not counted:$$missing"; fi; \
	test $$cases_rc -eq 0 && test -z "$$missing" && test $$report_rc -eq 0
