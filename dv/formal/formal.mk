# formal proofs of the memory path, the row cache and the reprojection engine, and their
# properties in simulation

FORMAL_BUILD := $(or $(BUILD),build)/formal
FORMAL_PROOFS := fifo_order arbiter_request arbiter_write arbiter_drop arbiter_write_bound \
	arbiter_fetch_bound decoder_cache
FORMAL_JOBS ?= 3
FORMAL_SVA_SEEDS := 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16
FORMAL_SOURCES := $(shell cat rtl/common/common.f rtl/arbiter/arbiter.f rtl/decoder/decoder.f) \
	dv/formal/formal_arbiter_pkg.sv dv/formal/formal_arbiter_env.sv dv/formal/formal_decoder_pkg.sv \
	$(foreach proof,$(FORMAL_PROOFS),dv/formal/formal_$(proof).sv) dv/formal/tb_formal.sv

# reprojection engine, with its own harness in simulation
FORMAL_RP_PROOFS := rp_control_commit rp_transform_pose rp_ring_buffer rp_fetch_order \
	rp_fetch_window rp_fetch_slots
FORMAL_RP_SOURCES := $(shell cat rtl/reproject/reproject_syn.f) dv/formal/formal_rp_pkg.sv \
	$(FORMAL_RP_PROOFS:rp_%=dv/formal/formal_rp_%.sv) dv/formal/tb_formal_rp.sv
FORMAL_ALL_PROOFS := $(FORMAL_PROOFS) $(FORMAL_RP_PROOFS)

# Each task is a make job, so the proofs share the jobserver with the other checks, and the
# slowest proofs start first.
FORMAL_FIRST := arbiter_write arbiter_fetch_bound arbiter_drop decoder_cache
FORMAL_TASKS := $(foreach proof,$(filter $(FORMAL_ALL_PROOFS),$(FORMAL_FIRST)) \
	$(filter-out $(FORMAL_FIRST),$(FORMAL_ALL_PROOFS)),$(proof)-prove) \
	$(FORMAL_ALL_PROOFS:%=%-cover)

.PHONY: formal $(FORMAL_TASKS:%=formal-%)

$(FORMAL_TASKS:%=formal-%): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@TMPDIR=/tmp sby -f -d $(FORMAL_BUILD)/$* dv/formal/$(firstword $(subst -, ,$*)).sby \
		$(lastword $(subst -, ,$*)) > $(FORMAL_BUILD)/$*.log 2>&1; true

# A failed build leaves no binary, and the SVA runs below report it. MULTIDRIVEN is waived for
# tb_formal because Verilator counts its force of the harness tokens as a second writer of those
# registers. make lint and make elab check the RTL for multiple drivers.
$(FORMAL_BUILD)/sva/Vtb_formal: $(FORMAL_SOURCES)
	@rm -rf $(@D) && mkdir -p $(@D)
	@verilator --cc --exe --main --timing --assert --x-initial unique --x-assign unique \
		--timescale 1ns/1ps -Wno-fatal -Wno-MULTIDRIVEN -O2 --top-module tb_formal \
		--output-groups $(FORMAL_JOBS) --Mdir $(@D) -o Vtb_formal $(FORMAL_SOURCES) \
		> $(@D)/build.log 2>&1 || true
	@$(MAKE) --no-print-directory -C $(@D) -f Vtb_formal.mk >> $(@D)/build.log 2>&1 || true

$(FORMAL_BUILD)/sva_rp/Vtb_formal_rp: $(FORMAL_RP_SOURCES)
	@rm -rf $(@D) && mkdir -p $(@D)
	@verilator --cc --exe --main --timing --assert --x-initial unique --x-assign unique \
		--timescale 1ns/1ps -Wno-fatal -O2 --top-module tb_formal_rp --output-groups $(FORMAL_JOBS) \
		--Mdir $(@D) -o Vtb_formal_rp $(FORMAL_RP_SOURCES) > $(@D)/build.log 2>&1 || true
	@$(MAKE) --no-print-directory -C $(@D) -f Vtb_formal_rp.mk >> $(@D)/build.log 2>&1 || true

# Each proof has a prove task and a cover task, and both must pass. The engine and depth of the
# prove task are read from its .sby file, so a bounded proof reports its depth. A timeout, an
# unknown result or a missing status counts as a failure. A simulation seed passes only with exit
# code 0, a PASS line and no FAIL, %Error or %Fatal line in its log.
formal:
	@rm -rf $(FORMAL_TASKS:%=$(FORMAL_BUILD)/%) $(FORMAL_TASKS:%=$(FORMAL_BUILD)/%.log)
	@$(MAKE) --no-print-directory -k $(PARALLEL) $(FORMAL_TASKS:%=formal-%) \
		$(FORMAL_BUILD)/sva/Vtb_formal $(FORMAL_BUILD)/sva_rp/Vtb_formal_rp
	@passed=0; failed=0; \
	for proof in $(FORMAL_ALL_PROOFS); do \
		sby_file=dv/formal/$$proof.sby; \
		engine=$$(awk '/^\[/ { section = $$0 } section == "[engines]" && sub(/^prove: */, "")' \
			$$sby_file 2>/dev/null); \
		mode=$$(sed -n 's/^prove: mode //p' $$sby_file 2>/dev/null); \
		depth=$$(sed -n 's/^prove: depth //p' $$sby_file 2>/dev/null); \
		cover_depth=$$(sed -n 's/^cover: depth //p' $$sby_file 2>/dev/null); \
		prove_status=$$(cut -d ' ' -f 1 $(FORMAL_BUILD)/$$proof-prove/status 2>/dev/null); \
		cover_status=$$(cut -d ' ' -f 1 $(FORMAL_BUILD)/$$proof-cover/status 2>/dev/null); \
		covers=$$(grep -c 'Reached cover statement' $(FORMAL_BUILD)/$$proof-cover.log 2>/dev/null); \
		deepest=$$(sed -n 's/.*Reached cover statement in step \([0-9]*\).*/\1/p' \
			$(FORMAL_BUILD)/$$proof-cover.log 2>/dev/null | sort -n | tail -n 1); \
		seconds=$$(sed -n 's/.*summary: Elapsed clock time.*(\([0-9]*\)).*/\1/p' \
			$(FORMAL_BUILD)/$$proof-prove.log 2>/dev/null); \
		if [ -z "$$engine" ]; then bound="no prove task"; \
		elif [ "$$mode" = prove ] && case "$$engine" in abc\ pdr*) true;; *) false;; esac; then \
			bound="unbounded"; else bound="bounded to depth $${depth:-20}"; fi; \
		summary="$$bound ($$engine), $${seconds:-?} s, $$covers covers reached by step $${deepest:-none} of $$cover_depth"; \
		if [ "$$prove_status" = PASS ] && [ "$$cover_status" = PASS ] && [ "$$covers" -gt 0 ]; then \
			passed=$$((passed + 1)); echo "PASS $$proof: $$summary"; \
		else \
			failed=$$((failed + 1)); \
			echo "FAIL $$proof: proof $${prove_status:-no result}, covers $${cover_status:-no result}, $$summary"; \
			grep -h -m 3 'failed assertion\|unreached cover\|ERROR' $(FORMAL_BUILD)/$$proof-*.log 2>/dev/null; \
		fi; \
	done; \
	if test -x $(FORMAL_BUILD)/sva/Vtb_formal; then \
		for seed in $(FORMAL_SVA_SEEDS); do \
			if $(FORMAL_BUILD)/sva/Vtb_formal +seed=$$seed +verilator+rand+reset+2 \
				+verilator+seed+$$seed > $(FORMAL_BUILD)/sva/seed$$seed.log 2>&1 \
				&& grep -q '^PASS formal-sva' $(FORMAL_BUILD)/sva/seed$$seed.log \
				&& ! grep -q -E '%Error|%Fatal|^FAIL' $(FORMAL_BUILD)/sva/seed$$seed.log; then \
				passed=$$((passed + 1)); echo "PASS formal-sva seed $$seed"; \
			else failed=$$((failed + 1)); echo "FAIL formal-sva seed $$seed"; \
				grep -E '%Error|%Fatal|^FAIL' $(FORMAL_BUILD)/sva/seed$$seed.log | head -n 5; fi; \
		done; \
	else failed=$$((failed + 1)); echo "FAIL formal-sva: build failed"; \
		tail -n 20 $(FORMAL_BUILD)/sva/build.log; fi; \
	if test -x $(FORMAL_BUILD)/sva_rp/Vtb_formal_rp; then \
		for seed in $(FORMAL_SVA_SEEDS); do \
			if $(FORMAL_BUILD)/sva_rp/Vtb_formal_rp +seed=$$seed +verilator+rand+reset+2 \
				+verilator+seed+$$seed > $(FORMAL_BUILD)/sva_rp/seed$$seed.log 2>&1 \
				&& grep -q '^PASS formal-sva' $(FORMAL_BUILD)/sva_rp/seed$$seed.log \
				&& ! grep -q -E '%Error|%Fatal|^FAIL' $(FORMAL_BUILD)/sva_rp/seed$$seed.log; then \
				passed=$$((passed + 1)); echo "PASS formal-rp-sva seed $$seed"; \
			else failed=$$((failed + 1)); echo "FAIL formal-rp-sva seed $$seed"; \
				grep -E '%Error|%Fatal|^FAIL' $(FORMAL_BUILD)/sva_rp/seed$$seed.log | head -n 5; fi; \
		done; \
	else failed=$$((failed + 1)); echo "FAIL formal-rp-sva: build failed"; \
		tail -n 20 $(FORMAL_BUILD)/sva_rp/build.log; fi; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
