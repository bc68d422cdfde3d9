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

.PHONY: help lint test elab formal mutants coverage synth place pnr gls python clean

help:
	@echo "targets: lint elab test formal mutants mutants-ci coverage quality synth place pnr gls clean"

# python environment with the packages the model imports
$(BUILD)/venv/.done:
	python3 -m venv --system-site-packages $(BUILD)/venv
	$(BUILD)/venv/bin/pip install --no-cache-dir --quiet numpy scipy
	touch $@

python: $(BUILD)/venv/.done

VERIBLE_FORMAT ?= verible-verilog-format

# slang's useless-cast is waived because a width cast in a generic RAM or
# FIFO is needed at some sizes and a no-op at others.
lint:
	@command -v $(VERIBLE_FORMAT) > /dev/null || { echo "lint: $(VERIBLE_FORMAT) not found"; exit 1; }
	@files=$$(find rtl -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.v' \) | sort); \
	test -n "$$files" || { echo "lint: no RTL files under rtl/"; exit 1; }; \
	failed=0; \
	for file in $$files; do \
		$(VERIBLE_FORMAT) --verify "$$file" > /dev/null 2>&1 || \
			{ echo "lint: $$file differs from the Verible format or does not parse"; failed=1; }; \
	done; \
	test $$failed -eq 0 && echo "lint: $$(echo "$$files" | wc -l) RTL files in the Verible format"
	verilator --lint-only -Wall -f $(RTL_F) --top-module $(TOP)
	slang -f $(RTL_F) --top $(TOP) -Wextra -Werror -Wno-useless-cast --error-limit=50
	@echo "lint: verilator and slang clean on $(TOP)"

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -s syn/elab.ys
	@echo "elab: no latch, loop, undriven or multiply driven net"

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

test: python
	$(PYTHON) dv/model/selftest.py
	$(MAKE) --no-print-directory test-palette PYTHON=$(abspath $(PYTHON))
	$(MAKE) --no-print-directory test-arbiter
	$(MAKE) --no-print-directory test-decoder PYTHON=$(abspath $(PYTHON))
	$(MAKE) --no-print-directory test-top PYTHON=$(abspath $(PYTHON))
	$(MAKE) --no-print-directory test-regs PYTHON=$(abspath $(PYTHON))
	$(MAKE) --no-print-directory quality PYTHON=$(abspath $(PYTHON))

synth:
	mkdir -p $(BUILD)/synth
	cd $(BUILD)/synth && make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) synth
	set -o pipefail; GFBC_NETLIST=$(abspath $(BUILD))/synth/results/ihp-sg13g2/gfbc/base/1_2_yosys.v \
		sta -no_init -no_splash -exit syn/sta.tcl | tee $(BUILD)/synth/sta.log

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
