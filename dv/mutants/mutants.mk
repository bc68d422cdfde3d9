# planted faults, each run on its own copy of the design

MUTANT_OUT := $(abspath $(BUILD))/mutants

.PHONY: mutants mutants-ci

# every row a job of its own, sharing the jobserver with the other checks
mutant-%:
	@BUILD=$(abspath $(BUILD)) PYTHON=$(abspath $(PYTHON)) dv/mutants/run.sh --one $*

mutants mutants-ci: python
	@test -x $(PYTHON) || { echo "no python at $(PYTHON)"; exit 1; }
	@rm -f $(MUTANT_OUT)/*/result
	@$(MAKE) --no-print-directory -k $(PARALLEL) \
		$(addprefix mutant-,$(shell dv/mutants/run.sh --list $(if $(filter mutants-ci,$@),ci,all)))
	@BUILD=$(abspath $(BUILD)) dv/mutants/run.sh --tally $(if $(filter mutants-ci,$@),ci,all)
