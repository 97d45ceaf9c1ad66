# units whose mutants run, named by their test lists in dv/tests (all for the
# whole table)
MUTANT_UNITS   ?= regs buffer trace_path codec stats top checker
MUTANT_DIR     ?= $(BUILD)/mutants
MUTANT_JOBS    ?= $(JOBS)
MUTANT_TIMEOUT ?= $(TEST_TIMEOUT)
# rows to run within those units, all when empty
MUTANT_IDS     ?=
# seconds for each equivalence proof
MUTANT_PROOF_TIMEOUT ?= 1800
# GB of virtual memory for each proof
MUTANT_PROOF_MEMORY ?= 6

mutants:
	@MUTANT_DIR='$(MUTANT_DIR)' MUTANT_JOBS='$(MUTANT_JOBS)' MUTANT_TIMEOUT='$(MUTANT_TIMEOUT)' \
	MUTANT_PROOF_TIMEOUT='$(MUTANT_PROOF_TIMEOUT)' MUTANT_IDS='$(MUTANT_IDS)' \
	MUTANT_PROOF_MEMORY='$(MUTANT_PROOF_MEMORY)' \
	SIM_ERROR_LINES='$(SIM_ERROR_LINES)' \
	bash dv/mutants/run.sh $(MUTANT_UNITS)

.PHONY: mutants
