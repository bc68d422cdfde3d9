# palette engine testbench at every stage count

PALETTE_ITERS := 1 2 3 4
VERILATOR ?= verilator
PALETTE_SEED ?= 5
PALETTE_ROOT := $(or $(BUILD),build)/palette
PALETTE_PYTHON ?= $(if $(wildcard $(PYTHON)),$(PYTHON),python3)
PALETTE_SOURCES := rtl/common/common.f rtl/palette/palette.f $(wildcard rtl/common/*.sv) \
	$(wildcard rtl/palette/*.sv) dv/unit/palette/tb_palette.sv
PALETTE_GENERATOR := dv/unit/palette/gen_palette.py $(wildcard dv/model/*.py)

# warnings are reported by make lint, so they do not stop a simulation build
PALETTE_VFLAGS := --cc --exe --main --timing --assert --x-initial unique --x-assign unique \
	--timescale 1ns/1ps -Wno-fatal -O2 --top-module tb_palette

.PHONY: test-palette
.PRECIOUS: $(PALETTE_ROOT)/i%/obj/Vtb_palette

# The runs take a few seconds, so the C++ is compiled without optimization, and the compile
# takes its jobs from the jobserver.
$(PALETTE_ROOT)/i%/obj/Vtb_palette: $(PALETTE_SOURCES)
	@mkdir -p $(PALETTE_ROOT)/i$*
	$(VERILATOR) $(PALETTE_VFLAGS) -GITERS=$* --output-groups 2 --Mdir $(PALETTE_ROOT)/i$*/obj \
		-o Vtb_palette -f rtl/common/common.f -f rtl/palette/palette.f dv/unit/palette/tb_palette.sv \
		> $(PALETTE_ROOT)/i$*/build.log 2>&1 || { tail -n 30 $(PALETTE_ROOT)/i$*/build.log; exit 1; }
	$(MAKE) --no-print-directory -C $(PALETTE_ROOT)/i$*/obj -f Vtb_palette.mk OPT_FAST=-O0 \
		>> $(PALETTE_ROOT)/i$*/build.log 2>&1 || { tail -n 30 $(PALETTE_ROOT)/i$*/build.log; exit 1; }

palette-i%: $(PALETTE_GENERATOR)
	@rm -rf $(PALETTE_ROOT)/i$*/data && mkdir -p $(PALETTE_ROOT)/i$*
	@$(PALETTE_PYTHON) dv/unit/palette/gen_palette.py --iters $* --seed $(PALETTE_SEED) \
		$(PALETTE_ROOT)/i$*/data > $(PALETTE_ROOT)/i$*/gen.log 2>&1 || \
		{ cat $(PALETTE_ROOT)/i$*/gen.log; echo "FAIL palette_i$*: stimulus generation failed"; exit 1; }
	@$(MAKE) -s --no-print-directory $(PALETTE_ROOT)/i$*/obj/Vtb_palette || \
		{ echo "FAIL palette_i$*: build failed"; exit 1; }
	@$(PALETTE_ROOT)/i$*/obj/Vtb_palette $$(cat $(PALETTE_ROOT)/i$*/data/args.txt) \
		+verilator+rand+reset+2 +verilator+seed+$(PALETTE_SEED) > $(PALETTE_ROOT)/i$*/sim.log 2>&1; \
	rc=$$?; \
	result=$$(grep -E '^(PASS|FAIL) ' $(PALETTE_ROOT)/i$*/sim.log | tail -n 1); \
	if [ $$rc -eq 0 ] && [ "$$result" = "PASS palette_i$*" ]; then echo "$$result"; exit 0; fi; \
	grep -E '^ERROR|%(Error|Fatal)' $(PALETTE_ROOT)/i$*/sim.log | head -n 10; \
	if [ -n "$$result" ]; then echo "$$result"; else echo "FAIL palette_i$*: simulator exited with code $$rc"; fi; \
	exit 1

test-palette:
	@passed=0; failed=0; \
	for iters in $(PALETTE_ITERS); do \
		if $(MAKE) -s --no-print-directory palette-i$$iters; then passed=$$((passed + 1)); \
		else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
