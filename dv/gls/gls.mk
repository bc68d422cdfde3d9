# gate-level simulation of the make synth netlist in Icarus

GLS_BUILD := $(or $(BUILD),build)
GLS_TOP := $(or $(SYN_TOP),gfbc_top)
GLS_RESULTS := ihp-sg13g2/gfbc/base/1_2_yosys.v

# testbench, case generator and folders of each top, matching those of make synth
ifeq ($(GLS_TOP),gfbc_top)
GLS_DIR := $(GLS_BUILD)/gls
GLS_NETLIST ?= $(GLS_BUILD)/synth/results/$(GLS_RESULTS)
GLS_CASE ?= gls_reset_ready
GLS_CASE_FILE := dv/tests/cases/$(GLS_CASE).json
GLS_GENERATOR := dv/model/gen_case.py
GLS_BENCH := tb_gls
else ifeq ($(GLS_TOP),gfbc_reproject)
GLS_DIR := $(GLS_BUILD)/gls-$(GLS_TOP)
GLS_NETLIST ?= $(GLS_BUILD)/synth-$(GLS_TOP)/results/$(GLS_RESULTS)
GLS_CASE ?= gls_commit_reset
GLS_CASE_FILE := dv/tests/cases/reproject/$(GLS_CASE).json
GLS_GENERATOR := dv/reproject/model/rp_gen_case.py
GLS_BENCH := tb_gls_reproject
endif
GLS_SYNTH_TOP := $(if $(filter-out gfbc_top,$(GLS_TOP)), SYN_TOP=$(GLS_TOP))
GLS_TIMEOUT ?= 7200
GLS_PYTHON ?= $(if $(wildcard $(PYTHON)),$(PYTHON),python3)
GLS_CELLS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GLS_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog

# Specify blocks are dropped, so every cell has zero delay, and the vendor's
# SRAM models take their zero-delay branch under FUNCTIONAL to match.
GLS_IVERILOG_FLAGS := -g2012 -gno-specify -DFUNCTIONAL -s $(GLS_BENCH)

.PHONY: gls

gls:
	@test -n "$(GLS_BENCH)" || { echo "FAIL gls: no gate-level testbench for $(GLS_TOP)"; exit 1; }
	@test -f "$(GLS_NETLIST)" || { echo "FAIL gls: no netlist $(GLS_NETLIST), run make synth$(GLS_SYNTH_TOP)"; \
		exit 1; }
	@test -f "$(GLS_CELLS)/sg13g2_stdcell.v" && test -f "$(GLS_CELLS)/sg13g2_udp.v" && \
		test -f "$(GLS_SRAM)/RM_IHPSG13_1P_core_behavioral_bm_bist.v" || \
		{ echo "FAIL gls: cell or SRAM models missing under PDK_ROOT '$(PDK_ROOT)'"; exit 1; }
	@command -v iverilog > /dev/null && command -v vvp > /dev/null || \
		{ echo "FAIL gls: iverilog not found"; exit 1; }
	@rm -rf $(GLS_DIR) && mkdir -p $(GLS_DIR)/case
	@$(GLS_PYTHON) $(GLS_GENERATOR) $(GLS_CASE_FILE) $(GLS_DIR)/case \
		> $(GLS_DIR)/gen.log 2>&1 || { tail -n 20 $(GLS_DIR)/gen.log; \
		echo "FAIL gls: case generation failed"; exit 1; }
	@echo "gls: compiling $(GLS_NETLIST)"
	@start=$$(date +%s); \
	iverilog $(GLS_IVERILOG_FLAGS) -o $(GLS_DIR)/$(GLS_BENCH).vvp dv/gls/$(GLS_BENCH).sv \
		$(GLS_NETLIST) $(GLS_CELLS)/sg13g2_stdcell.v $(GLS_CELLS)/sg13g2_udp.v \
		-y $(GLS_SRAM) -Y .v $(GLS_SRAM)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
		> $(GLS_DIR)/compile.log 2>&1; \
	rc=$$?; echo "gls: compile $$(( $$(date +%s) - start )) s" | tee -a $(GLS_DIR)/compile.log; \
	test $$rc -eq 0 || { grep -v 'sorry: ifnone\|Timing checks are not supported' \
		$(GLS_DIR)/compile.log | tail -n 20; echo "FAIL gls: compile failed"; exit 1; }
	@start=$$(date +%s); \
	timeout $(GLS_TIMEOUT) vvp -n $(GLS_DIR)/$(GLS_BENCH).vvp \
		$$(cat $(GLS_DIR)/case/args.txt $(GLS_DIR)/case/expect.txt) +case_dir=$(GLS_DIR)/case \
		> $(GLS_DIR)/sim.log 2>&1; \
	rc=$$?; echo "gls: simulation $$(( $$(date +%s) - start )) s" >> $(GLS_DIR)/sim.log; \
	grep -E '^(gls|PASS|FAIL)' $(GLS_DIR)/sim.log; \
	if [ $$rc -eq 124 ]; then echo "FAIL gls: time-out after $(GLS_TIMEOUT) s"; exit 1; fi; \
	test $$rc -eq 0 && grep -qx 'PASS gls' $(GLS_DIR)/sim.log || \
		{ echo "FAIL gls: simulator exited with code $$rc"; exit 1; }
