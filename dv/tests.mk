TEST_DIR      := $(BUILD)/test
empty         :=
space         := $(empty) $(empty)
VERILATOR_DIR := $(BUILD)/verilator
TEST_LISTS    ?= $(filter-out dv/tests/known_issues.list,$(sort $(wildcard dv/tests/*.list)))
KNOWN_ISSUES  ?= dv/tests/known_issues.list
TEST_TIMEOUT  ?= 1200
BUILD_TIMEOUT ?= 3600
# The simulators that may run a test. Each test runs in one of them: in
# Verilator, whose runs give the coverage, or in the event simulator for the
# tops of SIM_ONLY_TOPS. TEST_BOTH=1 runs each test in every simulator of
# TEST_TOOLS, and a test then passes when every run passes.
TEST_TOOLS    ?= verilator sim
TEST_BOTH     ?=

# Tests of these tops run in the event simulator. Each of their Verilator
# models compiles the whole top-level testbench again, which takes about
# half an hour, and the maximum checker build's model took over 20 minutes
# to verilate with line coverage. The maximum merger's model took 1,214 CPU
# seconds to build, where its five tests take about 50 each in the event
# simulator. make test-both builds them too.
SIM_ONLY_TOPS ?= tb_top_min tb_top_max tb_top_ts64 tb_top_axi128 tb_top_buf64 tb_top_reduced \
  tb_top_no_codec tb_top_no_checker tb_top_no_stats tb_top_no_axi tb_checker_max tb_trigger \
  tb_merger_max
test_tools = $($(1).tools)

# Verilator builds. The maximum build of the top level takes 4 GB to
# verilate and 25 CPU minutes to compile, so the model is written in small
# files, verilated before the compiler starts, and no more than
# VERILATOR_SLOTS builds run at once. Light C++ optimisation (-O1, and none
# for the start-up code) compiles in about half the time of the default.
# With none at all the runs were fifteen times slower. The testbench's long
# initial-block coroutines are the exception, see dv/verilator_model.mk.
VERILATOR_SLOTS      ?= 3
VERILATOR_BUILD_JOBS ?= 3
# The first build (tb_top's) is the longest job of the run and every
# one of its tests waits for it, so its compile takes a job for each core
# (JOBS) and the simulator runs share the machine with it.
VERILATOR_FIRST_BUILD_JOBS ?= $(JOBS)
# Every other build and every run starts at the lower priority TEST_NICE,
# so that the first build keeps its cores on a full machine. In CI it took
# 1,256 s among the other jobs, and 460 s alone with eight compile jobs.
TEST_NICE ?= 10
test_nice  = $(if $(filter-out 0,$(TEST_NICE)),nice -n $(TEST_NICE))
build_nice = $(if $(build.$*.first),,$(test_nice))
VERILATOR_TEST_FLAGS := --main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --quiet --output-split 5000
# Line, branch and cover-point counts for make coverage. The testbench and the
# wrappers in syn/ are left out of the line counts by the control file.
VERILATOR_COVERAGE_FLAGS ?= --coverage-line --coverage-user dv/coverage/coverage.vlt
VERILATOR_MAKE_FLAGS := OPT_FAST=-O1 OPT_SLOW=-O0
# Verilating tb_top took 321 CPU seconds, 220 of them in the gate pass, and
# line coverage added 160 in the statement reorder pass. Both passes are
# skipped for the tops below, which brought it to 88 seconds with coverage,
# tb_checker from 219 to 52 seconds and tb_checker_smoke from 78 to 24. On
# tb_top of a later revision, verilating with the gate pass was stopped
# unfinished after 15 CPU minutes.
VERILATOR_QUICK_TOPS ?= tb_top tb_checker tb_checker_min tb_top_checker tb_checker_smoke
VERILATOR_QUICK_FLAGS := -fno-gate -fno-reorder
VERILATOR_RUN_FLAGS  := +verilator+rand+reset+2
VERILATOR_ERROR_LINES := ^%(Error|Fatal)

# Wall and CPU seconds of a recipe, from $(2) (its start) and the times of
# the shell's waited-for children, and $(3) onto the second line of result
# file $(1).
# The builtin writes to a file because a subshell would not see the times.
define record_times
times > $(1).times; \
echo "seconds $$(($$(date +%s) - $(2))) cpu $$(awk 'END { \
  split($$0, part, /[ ms]+/); printf "%d", part[1] * 60 + part[2] + part[3] * 60 + part[4] }' $(1).times)$(3)" >> $(1); \
rm -f $(1).times
endef

# A test passes when its run ends with 0, within the time-out, and its log
# holds no error line of the tool. $(1) result file, $(2) log, $(3) error
# lines, and the run's exit code in $$status.
define judge
if [ $$status -eq 124 ]; then \
  echo "FAIL time-out after $(TEST_TIMEOUT) s" > $(1); \
elif [ $$status -ne 0 ]; then \
  echo "FAIL exit $$status" > $(1); \
elif grep -qE '$(3)' $(2); then \
  echo "FAIL error in the log" > $(1); \
else \
  echo PASS > $(1); \
fi
endef

test:
	@mkdir -p $(TEST_DIR)
	@rm -f $(TEST_DIR)/verilator.tests
	@awk -v slots=$(VERILATOR_SLOTS) -v tools='$(TEST_TOOLS)' -v sim_only='$(SIM_ONLY_TOPS)' \
	  -v both='$(TEST_BOTH)' -f dv/testlist.awk /dev/null $(TEST_LISTS) > $(TEST_DIR)/tests.mk
	@$(MAKE) --no-print-directory -j$(JOBS) TEST_RUN=1 test-summary

ifeq ($(TEST_RUN),1)
include $(TEST_DIR)/tests.mk
endif

# The Verilator builds come first, largest first, so that the longest jobs
# start at once and the runs fill the other job slots. A build's result
# only feeds its tests, which fail when it does.
test-summary: $(RUN_BUILDS:%=$(VERILATOR_DIR)/%/build.result) \
  $(foreach test,$(TESTS),$(foreach tool,$(call test_tools,$(test)),$(TEST_DIR)/$(test)/$(tool).result))
	@printf '%s\n' $(foreach test,$(TESTS),$(if $(filter verilator,$(call test_tools,$(test))),$(test))) \
	  > $(TEST_DIR)/verilator.tests
	@TEST_RUNS='$(foreach test,$(TESTS),$(test):$(subst $(space),+,$(strip $(call test_tools,$(test)))))' \
	VERILATOR_BUILDS='$(RUN_BUILDS:%=$(VERILATOR_DIR)/%)' \
	sh dv/test_summary.sh $(TEST_DIR) '$(KNOWN_ISSUES)' $(TESTS)

# simulator
$(TEST_DIR)/%/sim.result: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@status=0; start=$$(date +%s); \
	awk -f dv/flist.awk $($*.flist) > $(@D)/sim.f 2> $(@D)/sim.log || status=$$?; \
	awk -v mode=c -f dv/flist.awk $($*.flist) > $(@D)/sim.c 2>> $(@D)/sim.log || status=$$?; \
	if [ $$status -ne 0 ]; then \
	  echo "FAIL file list $($*.flist)" > $@; \
	else \
	  $(test_nice) timeout $(TEST_TIMEOUT) $(call sim_command,$($*.top),$(@D)/sim.f,$$(cat $(@D)/sim.c),$($*.seed),$($*.args)) \
	    >> $(@D)/sim.log 2>&1 || status=$$?; \
	  $(call judge,$@,$(@D)/sim.log,$(SIM_ERROR_LINES)); \
	fi; \
	$(call record_times,$@,$$start)

# Verilator, one build for each pair of top and file list
# The model's own make runs outside the job server of this one, because a
# time-out that ends it while it holds job slots would lose them.
VERILATOR_ROOT_DIR = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)
CC      ?= gcc
C_FLAGS ?= -O2 -std=gnu11 -fPIC -Wall -I$(CMODEL_DIR) -I$(VERILATOR_ROOT_DIR)/include/vltstd

$(VERILATOR_DIR)/%/build.result: FORCE
	@mkdir -p $(@D)/c
	@rm -f $@
	@status=0; start=$$(date +%s); verilated=$$start; \
	awk -f dv/flist.awk $(build.$*.flist) > $(@D)/sources.f 2> $(@D)/build.log || status=$$?; \
	awk -v mode=c -f dv/flist.awk $(build.$*.flist) > $(@D)/sources.c 2>> $(@D)/build.log || status=$$?; \
	objects=; \
	for source in $$(cat $(@D)/sources.c); do \
	  object=$(abspath $(@D))/c/$$(echo $$source | tr / _).o; \
	  $(build_nice) $(CC) $(C_FLAGS) -c $$source -o $$object >> $(@D)/build.log 2>&1 || status=$$?; \
	  objects="$$objects $$object"; \
	done; \
	if [ $$status -eq 0 ]; then \
	  $(build_nice) timeout $(BUILD_TIMEOUT) $(VERILATOR) $(VERILATOR_TEST_FLAGS) $(VERILATOR_COVERAGE_FLAGS) \
	    $(if $(filter $(build.$*.top),$(VERILATOR_QUICK_TOPS)),$(VERILATOR_QUICK_FLAGS)) --top-module $(build.$*.top) \
	    -f $(@D)/sources.f $$objects --Mdir $(@D)/obj -o simv >> $(@D)/build.log 2>&1 || status=$$?; \
	  verilated=$$(date +%s); \
	fi; \
	if [ $$status -eq 0 ]; then \
	  $(build_nice) timeout $(BUILD_TIMEOUT) env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
	    make -s -C $(@D)/obj -f V$(build.$*.top).mk -f $(CURDIR)/dv/verilator_model.mk \
	    -j $(if $(build.$*.first),$(VERILATOR_FIRST_BUILD_JOBS),$(VERILATOR_BUILD_JOBS)) $(VERILATOR_MAKE_FLAGS) \
	    >> $(@D)/build.log 2>&1 || status=$$?; \
	fi; \
	if [ $$status -eq 0 ]; then \
	  echo PASS > $@; \
	elif [ $$status -eq 124 ]; then \
	  echo "FAIL build time-out after $(BUILD_TIMEOUT) s" > $@; \
	else \
	  echo "FAIL build error" > $@; \
	fi; \
	$(call record_times,$@,$$start, verilate $$((verilated - start)))

$(TEST_DIR)/%/verilator.result: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@rm -f $(@D)/coverage.dat
	@status=0; start=$$(date +%s); \
	build=$(VERILATOR_DIR)/$($*.build); \
	built=$$(head -n 1 $$build/build.result 2> /dev/null); \
	built=$${built:-FAIL no build}; \
	if [ "$$built" != PASS ]; then \
	  echo "$$built, see $$build/build.log" > $@; \
	else \
	  $(test_nice) timeout $(TEST_TIMEOUT) $$build/obj/simv +verilator+seed+$($*.seed) $(VERILATOR_RUN_FLAGS) \
	    +verilator+coverage+file+$(@D)/coverage.dat $($*.args) > $(@D)/verilator.log 2>&1 || status=$$?; \
	  $(call judge,$@,$(@D)/verilator.log,$(VERILATOR_ERROR_LINES)); \
	fi; \
	$(call record_times,$@,$$start)

$(foreach test,$(TESTS),$(eval $(TEST_DIR)/$(test)/verilator.result: $(VERILATOR_DIR)/$($(test).build)/build.result))
$(foreach key,$(BUILD_KEYS),$(if $(build.$(key).after),$(eval \
  $(VERILATOR_DIR)/$(key)/build.result: | $(VERILATOR_DIR)/$(build.$(key).after)/build.result)))

# Violation-record latency at the top level, raw and coded, in the default
# and maximum builds (LATENCY_TESTS in dv/tests/top.list, the largest over a
# refresh run's members in top_codec_run_viol), and trigger-out
# latency of the tests that arm the sequencer on the violation
# (LATENCY_TRIG_TESTS). The tests armed on a branch that does not fire have
# no trigger-out figure and are in LATENCY_TESTS only. Each figure is printed
# even when its test fails, and a log without it fails the target. The target fails when a test fails or a
# figure is above its limit, unless the test is listed in KNOWN_ISSUES, which
# the line then says.
LATENCY_TOOL       ?= sim
LATENCY_LIMIT      := 16
LATENCY_TRIG_LIMIT := 10
LATENCY_TRIG_TESTS := top_viol_latency_armed top_codec_viol_latency_armed
LATENCY_TESTS      := top_viol_latency top_codec_viol_latency top_max_viol_latency top_max_codec_viol_latency \
  $(LATENCY_TRIG_TESTS) top_viol_latency_other top_codec_viol_latency_other top_codec_run_viol \
  top_viol_latency_armed_zero top_codec_viol_latency_armed_zero \
  top_viol_latency_armed_record top_codec_viol_latency_armed_record \
  top_viol_latency_load top_codec_viol_latency_load \
  top_max_viol_latency_load top_max_codec_viol_latency_load \
  top_viol_latency_two_loads top_codec_viol_latency_two_loads \
  top_viol_latency_load_traffic top_codec_viol_latency_load_traffic top_codec_run_load \
  top_viol_latency_block_end top_codec_viol_latency_block_end top_max_codec_viol_latency_block_end \
  top_viol_latency_block_traffic top_codec_viol_latency_block_traffic top_codec_viol_latency_block_traffic_2 \
  top_codec_viol_latency_block_traffic_3 top_max_codec_viol_latency_block_traffic

latency:
	@mkdir -p $(BUILD)
	@grep -E '^($(subst $(space),|,$(strip $(LATENCY_TESTS))))[[:space:]]' dv/tests/top.list > $(BUILD)/latency.list
	@$(MAKE) --no-print-directory test TEST_LISTS=$(BUILD)/latency.list TEST_TOOLS=$(LATENCY_TOOL) \
	  > $(BUILD)/latency.out 2>&1 || true; \
	status=0; \
	for test in $(LATENCY_TESTS); do \
	  log=$(TEST_DIR)/$$test/$(LATENCY_TOOL).log; \
	  figure=$$(sed -n 's/^\(run member \)\{0,1\}violation latency: \([0-9][0-9]*\) clocks.*$$/\2/p' $$log 2> /dev/null | head -n 1); \
	  result=$$(grep -E "^(PASS|FAIL) $$test( |$$)" $(BUILD)/latency.out | cut -d' ' -f1); \
	  known=$$(awk -v name=$$test '$$1 == name { print "yes"; exit }' $(KNOWN_ISSUES)); \
	  echo "violation-record latency, $$test: $${figure:-no figure} clocks (target $(LATENCY_LIMIT)), test $${result:-not run}, $(LATENCY_TOOL)$${known:+, a listed known issue}"; \
	  if [ -z "$$figure" ]; then \
	    echo "latency: no figure in $$log" >&2; status=1; \
	  elif [ -z "$$known" ] && { [ "$$result" != PASS ] || [ $$figure -gt $(LATENCY_LIMIT) ]; }; then \
	    status=1; \
	  fi; \
	  case " $(LATENCY_TRIG_TESTS) " in *" $$test "*) \
	    figure=$$(sed -n 's/^trigger-out latency on the violation: \([0-9][0-9]*\) clocks.*$$/\1/p' $$log 2> /dev/null | head -n 1); \
	    echo "trigger-out latency, $$test: $${figure:-no figure} clocks (target $(LATENCY_TRIG_LIMIT)), test $${result:-not run}, $(LATENCY_TOOL)$${known:+, a listed known issue}"; \
	    if [ -z "$$figure" ]; then \
	      echo "latency: no trigger-out figure in $$log" >&2; status=1; \
	    elif [ -z "$$known" ] && { [ "$$result" != PASS ] || [ $$figure -gt $(LATENCY_TRIG_LIMIT) ]; }; then \
	      status=1; \
	    fi;; \
	  esac; \
	done; \
	exit $$status

# every test in both simulators, the tops of SIM_ONLY_TOPS included
test-both:
	@$(MAKE) --no-print-directory test TEST_BOTH=1 TEST_TOOLS='verilator sim' SIM_ONLY_TOPS=

FORCE:

.PHONY: test test-both test-summary latency FORCE
