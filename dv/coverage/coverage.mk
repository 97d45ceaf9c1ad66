# Line and branch coverage of rtl/ and the cp_* cover points, from the data
# that the Verilator runs of the last make test in the same BUILD wrote.
COVERAGE_DIR        := $(BUILD)/coverage
COVERAGE_LIMIT      ?= 90
COVERAGE_EXCLUSIONS ?= dv/coverage/exclusions.txt
COVER_SOURCES       := $(sort $(wildcard rtl/*.sv dv/tb/pd_cover*.sv))

coverage:
	@python3 dv/coverage/coverage.py $(TEST_DIR) $(COVERAGE_DIR) $(COVERAGE_EXCLUSIONS) \
	  $(KNOWN_ISSUES) $(COVERAGE_LIMIT) $(COVER_SOURCES) | tee $(BUILD)/coverage.txt

.PHONY: coverage
