SHELL := /bin/bash
.DEFAULT_GOAL := help

BUILD ?= build
PYTHON ?= $(BUILD)/venv/bin/python
TOP ?= gfbc_top
RTL_F ?= rtl/gfbc.f
# one job a core, but no more than one for each 1.5 GB of free memory, because a testbench
# build or a long case can take over a gigabyte
ifndef JOBS
JOBS := $(shell awk -v cores=$$(nproc) '/^MemAvailable:/ { n = int($$2 / 1572864); \
	if (n < 1) n = 1; print (n < cores ? n : cores) }' /proc/meminfo)
endif
export TMPDIR ?= /tmp
# A sub-make gets its own -j only when no jobserver is open, so that nested makes share one.
PARALLEL = $(if $(findstring --jobserver,$(MAKEFLAGS)),,-j $(JOBS))

.PHONY: help check lint test selftest elab formal mutants coverage synth place pnr gls python clean

help:
	@echo "targets: check lint elab test selftest formal mutants mutants-ci coverage quality synth place pnr gls clean"

# python environment with the packages the model imports
$(BUILD)/venv/.done:
	python3 -m venv --system-site-packages $(BUILD)/venv
	$(BUILD)/venv/bin/pip install --no-cache-dir --quiet numpy scipy
	touch $@

python: $(BUILD)/venv/.done

VERIBLE_FORMAT ?= verible-verilog-format
# The format check passes a file that it cannot parse, so every file is parsed first.
VERIBLE_SYNTAX ?= verible-verilog-syntax

# slang's useless-cast is waived because a width cast in a generic RAM or
# FIFO is needed at some sizes and a no-op at others.
lint:
	@command -v $(VERIBLE_FORMAT) > /dev/null || { echo "lint: $(VERIBLE_FORMAT) not found"; exit 1; }
	@command -v $(VERIBLE_SYNTAX) > /dev/null || { echo "lint: $(VERIBLE_SYNTAX) not found"; exit 1; }
	@files=$$(find rtl -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.v' \) | sort); \
	test -n "$$files" || { echo "lint: no RTL files under rtl/"; exit 1; }; \
	failed=0; \
	for file in $$files; do \
		if ! $(VERIBLE_SYNTAX) "$$file" > /dev/null 2>&1; then \
			echo "lint: $$file does not parse"; failed=1; \
		elif ! $(VERIBLE_FORMAT) --verify "$$file" > /dev/null 2>&1; then \
			echo "lint: $$file differs from the Verible format"; failed=1; \
		fi; \
	done; \
	test $$failed -eq 0 && echo "lint: $$(echo "$$files" | wc -l) RTL files in the Verible format"
	verilator --lint-only -Wall -f $(RTL_F) --top-module $(TOP)
	slang -f $(RTL_F) --top $(TOP) -Wextra -Werror -Wno-useless-cast --error-limit=50
	@echo "lint: verilator and slang clean on $(TOP)"
	verilator --lint-only -Wall -f rtl/reproject/reproject.f --top-module gfbc_reproject
	slang -f rtl/reproject/reproject.f --top gfbc_reproject -Wextra -Werror -Wno-useless-cast \
		--error-limit=50
	@echo "lint: verilator and slang clean on gfbc_reproject"

# each top in turn, with the same checks
elab:
	mkdir -p $(BUILD)/elab
	GFBC_TOP=gfbc_top GFBC_FILES=rtl/gfbc_syn.f yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl
	@echo "elab: no latch, loop, undriven or multiply driven net in gfbc_top"
	GFBC_TOP=gfbc_reproject GFBC_FILES=rtl/reproject/reproject_syn.f \
		yosys -q -l $(BUILD)/elab/elab_reproject.log -c syn/elab.tcl
	@echo "elab: no latch, loop, undriven or multiply driven net in gfbc_reproject"

include dv/dv.mk
include dv/unit/palette/palette.mk
include dv/quality/quality.mk
include dv/unit/arbiter/arbiter.mk
include dv/unit/decoder/decoder.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk
include dv/coverage/coverage.mk
include dv/tests/regs/regs.mk
include dv/gls/gls.mk
include dv/reproject/reproject.mk
include dv/reproject/unit/ring_fetch.mk
include dv/reproject/regs/regs.mk

# The parts of make test run side by side, the top-level cases first because their builds and
# long cases take longest. Each part's output is printed in one piece when it ends.
TEST_PARTS := test-top test-reproject test-palette test-decoder test-arbiter quality selftest \
	test-regs test-ring-fetch test-rp-regs

test: python
	@$(MAKE) --no-print-directory -k $(PARALLEL) --output-sync=recurse $(TEST_PARTS) \
		PYTHON=$(abspath $(PYTHON))

selftest: python
	$(PYTHON) dv/model/selftest.py

# The checks of CI run side by side under one jobserver, and coverage waits for the cases of
# test. The last line adds up the tallies of the parts, and a target that fails without a tally
# counts as one failure.
CHECKS := lint elab test formal mutants-ci coverage

check: python
	@$(MAKE) --no-print-directory -k $(PARALLEL) --output-sync=recurse $(CHECKS) 2>&1 | \
		tee $(BUILD)/check.log; \
	awk -v status=$${PIPESTATUS[0]} '/^[0-9]+ passed, [0-9]+ failed$$/ { pass += $$1; fail += $$3 } \
		END { if (status && !fail) fail = 1; print pass + 0 " passed, " fail + 0 " failed"; \
		exit (fail > 0) }' $(BUILD)/check.log

coverage: | $(filter test,$(MAKECMDGOALS))

# both blocks side by side by default, SYN_TOP for one of them, each in a folder of its own
SYN_TOPS := $(or $(SYN_TOP),gfbc_top gfbc_reproject)
syn_dir = $(BUILD)/$(if $(filter gfbc_top,$(1)),synth,synth-$(1))

synth:
	@$(MAKE) --no-print-directory -k $(PARALLEL) --output-sync=recurse $(SYN_TOPS:%=synth-%)

synth-%:
	mkdir -p $(call syn_dir,$*)
	cd $(call syn_dir,$*) && make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
		GFBC_UNIT=$* synth
	set -o pipefail; GFBC_NETLIST=$(abspath $(call syn_dir,$*))/results/ihp-sg13g2/gfbc/base/1_2_yosys.v \
		GFBC_TOP=$* sta -no_init -no_splash -exit syn/sta.tcl | tee $(call syn_dir,$*)/sta.log

# placed timing of the make synth netlist, without routing
PLACE_STEPS := 2_1_floorplan 2_2_floorplan_macro 2_3_floorplan_tapcell 2_4_floorplan_pdn \
	2_floorplan 2_floorplan.sdc 3_1_place_gp_skip_io 3_2_place_iop 3_3_place_gp 3_4_place_resized
PLACE_RESULTS := $(BUILD)/place/results/ihp-sg13g2/gfbc/base

place:
	mkdir -p $(PLACE_RESULTS)
	cp $(BUILD)/synth/results/ihp-sg13g2/gfbc/base/1_synth.odb \
		$(BUILD)/synth/results/ihp-sg13g2/gfbc/base/1_synth.sdc $(PLACE_RESULTS)/
	cd $(BUILD)/place && for step in $(PLACE_STEPS); do \
		make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) NUM_CORES=$(JOBS) \
			REMOVE_ABC_BUFFERS=1 GPL_TIMING_DRIVEN=0 GPL_ROUTABILITY_DRIVEN=0 do-$$step || exit 1; \
	done
	set -o pipefail; GFBC_PLACED_ODB=$(abspath $(PLACE_RESULTS))/3_4_place_resized.odb \
		openroad -no_init -no_splash -exit syn/place.tcl | tee $(BUILD)/place/place.log

# units placed and routed one after another, with a table of their checks
pnr:
	syn/pnr.sh $(BUILD)/pnr $(JOBS)

clean:
	rm -rf $(BUILD)
