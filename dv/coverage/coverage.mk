# line, branch and cover point coverage of the top-level cases of the codec and of the
# reprojection engine, each block counted on its own

COV_DIR := $(DV_COV_DIR)
COV_TARGET ?= 90
COV_BLOCKS ?= codec reproject
VERILATOR_COVERAGE ?= verilator_coverage

COV_CODEC = $(filter codec,$(COV_BLOCKS))
COV_REPROJECT = $(filter reproject,$(COV_BLOCKS))
COV_CASE_DIRS = $(if $(COV_CODEC),$(DV_CASES:%=$(DV_CASE_OUT)/%)) \
	$(if $(COV_REPROJECT),$(RP_CASES:%=$(RP_CASE_OUT)/%))

.PHONY: coverage

# The cases of make test leave a coverage file beside each passed verdict. Make runs again only
# the cases whose verdict is missing or older than the case, the model or the binary, and a passed
# case without its coverage file. The cases of both blocks share one jobserver.
coverage: python
	@test -n "$(COV_CODEC)$(COV_REPROJECT)" && test -z "$(filter-out codec reproject,$(COV_BLOCKS))" || \
		{ echo "coverage: COV_BLOCKS is '$(COV_BLOCKS)', it must name codec, reproject or both"; exit 1; }
	@start=$$(date +%s); \
	for dir in $(COV_CASE_DIRS); do \
		test -s $$dir/coverage.dat || grep -qv "^PASS " $$dir/result 2>/dev/null || \
			rm -f $$dir/result; \
	done; \
	$(MAKE) -s --no-print-directory -k $(PARALLEL) DV_COVERAGE=yes RP_COVERAGE=yes \
		$(if $(COV_CODEC),$(DV_RESULTS)) $(if $(COV_REPROJECT),$(RP_RESULTS)); \
	cases_rc=$$?; \
	merge() { \
		block=$$1; out=$$2; cases_dir=$$3; shift 3; dats=""; missing=""; \
		rm -rf $$out/merged.dat $$out/annotated; \
		for name in "$$@"; do \
			dat=$$cases_dir/$$name/coverage.dat; \
			if grep -qx "PASS $$name" $$cases_dir/$$name/result 2>/dev/null && [ -s $$dat ]; then \
				dats="$$dats $$dat"; else missing="$$missing $$name"; fi; \
		done; \
		if [ -n "$$missing" ]; then echo "coverage: $$block cases failed or not run, not counted:$$missing"; fi; \
		test -n "$$dats" || { echo "coverage: no $$block case passed"; return 1; }; \
		mkdir -p $$out && \
		$(VERILATOR_COVERAGE) --write $$out/merged.dat $$dats > /dev/null && \
		$(VERILATOR_COVERAGE) --annotate $$out/annotated --annotate-min 1 \
			$$out/merged.dat > /dev/null && test -z "$$missing"; \
	}; \
	codec_rc=0; rp_rc=0; \
	$(if $(COV_CODEC), \
	merge codec $(COV_DIR) $(DV_CASE_OUT) $(DV_CASES) || codec_rc=1; \
	test -s $(COV_DIR)/merged.dat && \
	$(DV_PYTHON) dv/coverage/report.py --dat $(COV_DIR)/merged.dat \
		--exclusions dv/coverage/exclusions.txt --target $(COV_TARGET) \
		--uncovered $(COV_DIR)/uncovered.txt || codec_rc=1;) \
	$(if $(COV_REPROJECT), \
	merge reprojection $(RP_COV_DIR) $(RP_CASE_OUT) $(RP_CASES) || rp_rc=1; \
	test -s $(RP_COV_DIR)/merged.dat && \
	$(DV_PYTHON) dv/coverage/report.py --dat $(RP_COV_DIR)/merged.dat \
		--exclusions dv/coverage/exclusions.txt --target $(COV_TARGET) \
		--uncovered $(RP_COV_DIR)/uncovered.txt --rtl rtl/reproject/ \
		--cover-file dv/reproject/tb/tb_rp_cover.sv --per-file gfbc_reproject \
		--files 'rtl/reproject/*.sv' \
		--title reproject || rp_rc=1;) \
	echo "coverage: $$(( $$(date +%s) - start )) s wall time"; \
	test $$cases_rc -eq 0 && test $$codec_rc -eq 0 && test $$rp_rc -eq 0
