# unit testbench of the decoder

DECODER_BUILD := $(or $(BUILD),build)/unit/decoder
DECODER_BUILDS := ppc4 ppc2
DECODER_SEEDS := 1 2 3
DECODER_MAX_WIDTH := 720
DECODER_MAX_HEIGHT := 64
DECODER_PYTHON ?= $(if $(wildcard $(PYTHON)),$(PYTHON),python3)
DECODER_SOURCES := rtl/common/macros.f rtl/common/common.f rtl/decoder/decoder.f \
	$(wildcard rtl/common/*.sv rtl/common/macros/*.sv rtl/decoder/*.sv) \
	$(wildcard dv/unit/decoder/*.sv)
DECODER_TB := dv/unit/decoder/tb_decoder_scan.sv dv/unit/decoder/tb_decoder_fetch.sv \
	dv/unit/decoder/tb_decoder.sv

# warnings are reported by make lint, so they do not stop a simulation build
DECODER_VFLAGS := --cc --exe --main --timing --assert --x-initial unique --x-assign unique \
	--timescale 1ns/1ps -Wno-fatal -O2 --top-module tb_decoder

.PHONY: test-decoder
.PRECIOUS: $(DECODER_BUILD)/%/Vtb_decoder

# The runs take a few seconds, so the C++ is compiled without optimization, and the compile
# takes its jobs from the jobserver.
$(DECODER_BUILD)/ppc%/Vtb_decoder: $(DECODER_SOURCES)
	@mkdir -p $(@D)
	$(or $(VERILATOR),verilator) $(DECODER_VFLAGS) -GPPC=$* -GMAX_WIDTH=$(DECODER_MAX_WIDTH) \
		-GMAX_HEIGHT=$(DECODER_MAX_HEIGHT) --output-groups 2 --Mdir $(@D) -o Vtb_decoder \
		-f rtl/common/macros.f -f rtl/common/common.f -f rtl/decoder/decoder.f $(DECODER_TB) \
		> $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }
	$(MAKE) --no-print-directory -C $(@D) -f Vtb_decoder.mk OPT_FAST=-O0 >> $(@D)/build.log 2>&1 || \
		{ tail -n 30 $(@D)/build.log; exit 1; }

$(DECODER_BUILD)/data/pixels.hex: dv/unit/decoder/gen_decoder.py $(wildcard dv/model/*.py)
	@mkdir -p $(@D)
	@$(DECODER_PYTHON) dv/unit/decoder/gen_decoder.py \
		--pitch $$(( ($(DECODER_MAX_WIDTH) + 7) / 8 )) --rows $$(( ($(DECODER_MAX_HEIGHT) + 1) / 2 )) \
		$(@D) > $(@D)/gen.log 2>&1 || { cat $(@D)/gen.log; rm -f $@; exit 1; }

test-decoder: $(DECODER_BUILD)/data/pixels.hex $(foreach build,$(DECODER_BUILDS),$(DECODER_BUILD)/$(build)/Vtb_decoder)
	@passed=0; failed=0; \
	for build in $(DECODER_BUILDS); do for seed in $(DECODER_SEEDS); do \
		log=$(DECODER_BUILD)/$$build/seed$$seed.log; \
		$(DECODER_BUILD)/$$build/Vtb_decoder +seed=$$seed \
			+words=$(DECODER_BUILD)/data/words.hex +pixels=$(DECODER_BUILD)/data/pixels.hex \
			+verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1; \
		if grep -q '^PASS tb_decoder' $$log; then passed=$$((passed + 1)); \
			echo "PASS decoder $$build seed $$seed"; \
		else failed=$$((failed + 1)); echo "FAIL decoder $$build seed $$seed"; \
			grep -E '^ERROR|%Error|^FAIL' $$log | head -n 8; fi; \
	done; done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
