# units whose mutants run, named by their test lists in dv/tests (all for the
# whole table)
MUTANT_UNITS   ?= regs buffer trace_path codec stats top checker
MUTANT_DIR     ?= $(BUILD)/mutants
MUTANT_JOBS    ?= $(JOBS)
MUTANT_TIMEOUT ?= $(TEST_TIMEOUT)

mutants:
	@MUTANT_DIR='$(MUTANT_DIR)' MUTANT_JOBS='$(MUTANT_JOBS)' MUTANT_TIMEOUT='$(MUTANT_TIMEOUT)' \
	SIM_ERROR_LINES='$(SIM_ERROR_LINES)' \
	bash dv/mutants/run.sh $(MUTANT_UNITS)

.PHONY: mutants
