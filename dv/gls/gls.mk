# gate-level simulation of the make synth netlist in Icarus

GLS_BUILD := $(or $(BUILD),build)
GLS_DIR := $(GLS_BUILD)/gls
GLS_NETLIST ?= $(GLS_BUILD)/synth/results/ihp-sg13g2/gfbc/base/1_2_yosys.v
GLS_CASE ?= gls_reset_ready
GLS_TIMEOUT ?= 7200
GLS_PYTHON ?= $(if $(wildcard $(PYTHON)),$(PYTHON),python3)
GLS_CELLS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GLS_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog

# Specify blocks are dropped, so every cell has zero delay, and the vendor's
# SRAM models take their zero-delay branch under FUNCTIONAL to match.
GLS_IVERILOG_FLAGS := -g2012 -gno-specify -DFUNCTIONAL -s tb_gls

.PHONY: gls

gls:
	@test -f "$(GLS_NETLIST)" || { echo "FAIL gls: no netlist $(GLS_NETLIST), run make synth"; exit 1; }
	@test -f "$(GLS_CELLS)/sg13g2_stdcell.v" && test -f "$(GLS_CELLS)/sg13g2_udp.v" && \
		test -f "$(GLS_SRAM)/RM_IHPSG13_1P_core_behavioral_bm_bist.v" || \
		{ echo "FAIL gls: cell or SRAM models missing under PDK_ROOT '$(PDK_ROOT)'"; exit 1; }
	@command -v iverilog > /dev/null && command -v vvp > /dev/null || \
		{ echo "FAIL gls: iverilog not found"; exit 1; }
	@rm -rf $(GLS_DIR) && mkdir -p $(GLS_DIR)/case
	@$(GLS_PYTHON) dv/model/gen_case.py dv/tests/cases/$(GLS_CASE).json $(GLS_DIR)/case \
		> $(GLS_DIR)/gen.log 2>&1 || { tail -n 20 $(GLS_DIR)/gen.log; \
		echo "FAIL gls: case generation failed"; exit 1; }
	@echo "gls: compiling $(GLS_NETLIST)"
	@start=$$(date +%s); \
	iverilog $(GLS_IVERILOG_FLAGS) -o $(GLS_DIR)/tb_gls.vvp dv/gls/tb_gls.sv $(GLS_NETLIST) \
		$(GLS_CELLS)/sg13g2_stdcell.v $(GLS_CELLS)/sg13g2_udp.v \
		-y $(GLS_SRAM) -Y .v $(GLS_SRAM)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
		> $(GLS_DIR)/compile.log 2>&1; \
	rc=$$?; echo "gls: compile $$(( $$(date +%s) - start )) s" | tee -a $(GLS_DIR)/compile.log; \
	test $$rc -eq 0 || { grep -v 'sorry: ifnone\|Timing checks are not supported' \
		$(GLS_DIR)/compile.log | tail -n 20; echo "FAIL gls: compile failed"; exit 1; }
	@start=$$(date +%s); \
	timeout $(GLS_TIMEOUT) vvp -n $(GLS_DIR)/tb_gls.vvp \
		$$(cat $(GLS_DIR)/case/args.txt $(GLS_DIR)/case/expect.txt) +case_dir=$(GLS_DIR)/case \
		> $(GLS_DIR)/sim.log 2>&1; \
	rc=$$?; echo "gls: simulation $$(( $$(date +%s) - start )) s" >> $(GLS_DIR)/sim.log; \
	grep -E '^(gls|PASS|FAIL)' $(GLS_DIR)/sim.log; \
	if [ $$rc -eq 124 ]; then echo "FAIL gls: time-out after $(GLS_TIMEOUT) s"; exit 1; fi; \
	test $$rc -eq 0 && grep -qx 'PASS gls' $(GLS_DIR)/sim.log || \
		{ echo "FAIL gls: simulator exited with code $$rc"; exit 1; }
