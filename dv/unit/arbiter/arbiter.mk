# unit testbench of the frame memory arbiter

ARBITER_BUILD := $(or $(BUILD),build)/unit/arbiter
ARBITER_DEPTHS := 4 8 16
ARBITER_SEEDS := 1 2 3
ARBITER_TB := dv/unit/arbiter/tb_arbiter.sv
ARBITER_SOURCES := rtl/common/common.f rtl/arbiter/arbiter.f \
	$(wildcard rtl/common/*.sv rtl/arbiter/*.sv) $(ARBITER_TB)
ARBITER_VFLAGS := --cc --exe --main --timing --assert --x-initial unique --x-assign unique \
	--timescale 1ns/1ps -Wno-fatal -O2 --top-module tb_arbiter

.PHONY: test-arbiter
.PRECIOUS: $(ARBITER_BUILD)/depth%/Vtb_arbiter

# The runs take a few seconds, so the C++ is compiled without optimization, and the compile
# takes its jobs from the jobserver.
$(ARBITER_BUILD)/depth%/Vtb_arbiter: $(ARBITER_SOURCES)
	@mkdir -p $(@D)
	verilator $(ARBITER_VFLAGS) -GFIFO_DEPTH=$* --output-groups 2 --Mdir $(@D) -o Vtb_arbiter \
		-f rtl/common/common.f -f rtl/arbiter/arbiter.f $(ARBITER_TB) \
		> $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }
	$(MAKE) --no-print-directory -C $(@D) -f Vtb_arbiter.mk OPT_FAST=-O0 >> $(@D)/build.log 2>&1 || \
		{ tail -n 30 $(@D)/build.log; exit 1; }

test-arbiter: $(foreach depth,$(ARBITER_DEPTHS),$(ARBITER_BUILD)/depth$(depth)/Vtb_arbiter)
	@passed=0; failed=0; \
	for depth in $(ARBITER_DEPTHS); do for seed in $(ARBITER_SEEDS); do \
		log=$(ARBITER_BUILD)/depth$$depth/seed$$seed.log; \
		$(ARBITER_BUILD)/depth$$depth/Vtb_arbiter +seed=$$seed +verilator+rand+reset+2 \
			+verilator+seed+$$seed > $$log 2>&1; \
		if grep -q '^PASS tb_arbiter' $$log; then passed=$$((passed + 1)); \
			echo "PASS arbiter depth $$depth seed $$seed"; \
		else failed=$$((failed + 1)); echo "FAIL arbiter depth $$depth seed $$seed"; \
			grep -E '^ERROR|%Error|^FAIL' $$log | head -n 8; fi; \
	done; done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
