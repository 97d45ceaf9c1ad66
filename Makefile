SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:
.SUFFIXES:

BUILD     ?= build
.DEFAULT_GOAL := help
RTL_FLIST ?= rtl/pd_top.f
JOBS      ?= $(shell nproc)

# shipped builds
BUILDS      := default min max
default.top := pd_top
min.top     := pd_top_min
min.wrapper := syn/pd_top_min.sv
max.top     := pd_top_max
max.wrapper := syn/pd_top_max.sv

# minimum build with the AXI drain, the only one with a 128-bit drain
BUILDS          += min_axi
min_axi.top     := pd_top_min_axi
min_axi.wrapper := syn/pd_top_min_axi.sv

# minimum sizes with every unit built in, the whole top that is laid out and
# run as a netlist
BUILDS          += reduced
reduced.top     := pd_top_reduced
reduced.wrapper := syn/pd_top_reduced.sv
# The packer stays a module of its own in the netlist, so that the netlist
# test can watch its lines as the testbench does in the RTL.
reduced.keep    := pd_packer

# default build with one unit left out
OMITTED_UNITS := codec checker stats axi
BUILDS        += $(OMITTED_UNITS:%=no_%)
$(foreach unit,$(OMITTED_UNITS),$(eval no_$(unit).top := pd_top_no_$(unit)))
$(foreach unit,$(OMITTED_UNITS),$(eval no_$(unit).wrapper := syn/pd_top_no_$(unit).sv))

RAM_WRAPPER := pd_sram_1p
RAM_SOURCE  ?= rtl/pd_sram_1p.sv

# lint
VERILATOR         ?= verilator
VERILATOR_VERSION := 5.052
SLANG             ?= slang

# ASAP7 slow corner and the SRAM macros that the RAM wrapper instantiates
PLATFORM_DIR      = $(FLOW_HOME)/platforms/asap7
WC_NLDM_LIB_FILES = $(addprefix $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
TECH_LEF          = $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef
SC_LEF            = $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
DONT_USE_CELLS    = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SRAM_MACROS       = $(sort $(shell grep -ohE '\bfakeram7_[0-9]+x[0-9]+\b' $(RAM_SOURCE) 2> /dev/null))
ADDITIONAL_LEFS   = $(SRAM_MACROS:%=$(PLATFORM_DIR)/lef/%.lef)
ADDITIONAL_LIBS   = $(SRAM_MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)
SDC_FILE          := syn/pd_top.sdc

FLOW_DIR  := $(BUILD)/flow
SYNTH_DIR := $(BUILD)/synth

include tools/tools.mk
include tools/pnr.mk
include dv/tests.mk
include dv/coverage/coverage.mk
include dv/mutants/mutants.mk
include dv/formal/formal.mk

help:
	@echo "make lint         Verilator and slang on every shipped build"
	@echo "make elab         synthesis front end: latches, loops, drivers and memories"
	@echo "make test         every test of dv/tests/*.list in the simulator and in Verilator"
	@echo "make synth        default build (or SYNTH_BUILD) at the ASAP7 slow corner into $(SYNTH_DIR)"
	@echo "make topk-inexact busy and missed pairs of the top-k unit on its worst-case stream"
	@echo "make synth-boundaries  paths from one unit into another in one clock, units kept (reduced build or SYNTH_BUILD)"
	@echo "make synth-unit   one unit alone (UNIT_TOP, default pd_topk_k64, through its wrapper in syn/ if there is one)"
	@echo "make trig-latency trigger-out latency of a command, a violation and trig_i"
	@echo "make cmodel-test  C unit tests of the reference models"
	@echo "make compression  codec compression on sequential page hits and uniform random addresses"
	@echo "make coverage     line and branch coverage of rtl/ and the cover points, from the last make test"
	@echo "make mutants      mutants of the units in MUTANT_UNITS against their own tests"
	@echo "make latency      violation-record latency at the top level against its 16-clock target"
	@echo "make pnr          layout and equivalence of the units in UNITS, one after another, into $(BUILD)/pnr"
	@echo "make pnr-xcheck   a random top-level test on the reduced build's netlist, every register starting unknown"

# inputs
check-rtl-list:
	@test -f $(RTL_FLIST) || { echo "$(RTL_FLIST): file list of the design not found" >&2; exit 1; }

check-verilator:
	@$(VERILATOR) --version | grep -q "^Verilator $(VERILATOR_VERSION) " || \
	  { echo "lint needs Verilator $(VERILATOR_VERSION), found: $$($(VERILATOR) --version)" >&2; exit 1; }

check-flow-home:
	@test -n "$${FLOW_HOME:-}" || { echo "FLOW_HOME is not set: it must name the flow folder of OpenROAD-flow-scripts" >&2; exit 1; }
	@for file in $(WC_NLDM_LIB_FILES) $(TECH_LEF) $(SC_LEF) $(ADDITIONAL_LEFS) $(ADDITIONAL_LIBS); do \
	  test -f $$file || { echo "$$file: not found" >&2; exit 1; }; \
	done

# lint
lint:
	@$(MAKE) --no-print-directory -k -j$(words $(BUILDS)) --output-sync=target $(BUILDS:%=lint-%)

# Both tools run on each build, and the build fails if either finds anything.
lint-%: check-rtl-list check-verilator
	@echo "lint: $* build ($($*.top))"
	@status=0; \
	$(VERILATOR) --lint-only -Wall --quiet --top-module $($*.top) lint/verilator.vlt \
	  -f $(RTL_FLIST) $($*.wrapper) || status=1; \
	$(SLANG) -q -f lint/slang.f -f $(RTL_FLIST) $($*.wrapper) --top $($*.top) || status=1; \
	exit $$status

# elaboration
MACRO_PORTS := $(FLOW_DIR)/macro_ports.sv

$(MACRO_PORTS): $(wildcard $(RAM_SOURCE)) syn/macro_ports.awk | check-flow-home
	@mkdir -p $(@D)
	awk -f syn/macro_ports.awk $(ADDITIONAL_LEFS) /dev/null > $@

elab: $(MACRO_PORTS)
	@$(MAKE) --no-print-directory -k -j$(words $(BUILDS)) --output-sync=target $(BUILDS:%=elab-%)

elab-%: check-rtl-list $(MACRO_PORTS)
	@echo "elab: $* build ($($*.top))"
	@status=0; \
	$(call elab_command,$($*.top),-f $(RTL_FLIST) $($*.wrapper),$(MACRO_PORTS)) || status=1; \
	( $(call elab_memory_command,$($*.top),-f $(RTL_FLIST) $($*.wrapper),$(RAM_WRAPPER),$(FLOW_DIR)/$*) ) || status=1; \
	exit $$status

# synthesis of a shipped build, the default one unless SYNTH_BUILD names another
SYNTH_BUILD ?= default
synth_build_dir = $(if $(filter default,$(SYNTH_BUILD)),$(SYNTH_DIR),$(BUILD)/synth-$(SYNTH_BUILD))

synth: check-rtl-list check-flow-home
	@test -n "$($(SYNTH_BUILD).top)" || { echo "synth: no build named $(SYNTH_BUILD) in BUILDS" >&2; exit 1; }
	@mkdir -p $(synth_build_dir)
	@{ awk -f dv/flist.awk $(RTL_FLIST); for file in $($(SYNTH_BUILD).wrapper); do echo $$file; done; } \
	  > $(synth_build_dir)/sources.f
	@echo "synth: $(SYNTH_BUILD) build ($($(SYNTH_BUILD).top)), macros: $(or $(SRAM_MACROS),none)"
	@SYNTH_TOP=$($(SYNTH_BUILD).top) \
	SYNTH_OUT=$(synth_build_dir) \
	SYNTH_SOURCES="$$(cat $(synth_build_dir)/sources.f)" \
	SYNTH_SDC=$(SDC_FILE) \
	SYNTH_LIBS="$(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)" \
	SYNTH_LEFS="$(TECH_LEF) $(SC_LEF) $(ADDITIONAL_LEFS)" \
	SYNTH_DONT_USE="$(DONT_USE_CELLS)" \
	SYNTH_KEEP="$($(SYNTH_BUILD).keep)" \
	SYNTH_THREADS=$(SYNTH_THREADS) \
	TMPDIR=/tmp \
	$(synth_command) 2>&1 | tee $(synth_build_dir)/synth.log

# one unit alone, through a wrapper in syn/ where one fixes its parameters
UNIT_TOP ?= pd_topk_k64

synth-unit: check-rtl-list check-flow-home
	@mkdir -p $(BUILD)/synth-$(UNIT_TOP)
	@{ awk -f dv/flist.awk $(RTL_FLIST); if [ -f syn/$(UNIT_TOP).sv ]; then echo syn/$(UNIT_TOP).sv; fi; } > $(BUILD)/synth-$(UNIT_TOP)/sources.f
	@echo "synth: $(UNIT_TOP) alone"
	@SYNTH_TOP=$(UNIT_TOP) \
	SYNTH_OUT=$(BUILD)/synth-$(UNIT_TOP) \
	SYNTH_SOURCES="$$(cat $(BUILD)/synth-$(UNIT_TOP)/sources.f)" \
	SYNTH_SDC=$(SDC_FILE) \
	SYNTH_LIBS="$(WC_NLDM_LIB_FILES)" \
	SYNTH_LEFS="$(TECH_LEF) $(SC_LEF)" \
	SYNTH_DONT_USE="$(DONT_USE_CELLS)" \
	SYNTH_THREADS=$(SYNTH_THREADS) \
	TMPDIR=/tmp \
	$(synth_command) 2>&1 | tee $(BUILD)/synth-$(UNIT_TOP)/synth.log

# Paths that cross from one unit into another in one clock, with every unit
# kept in place. The reduced build is taken unless SYNTH_BUILD is given.
# BOUNDARY_BESIDE gives glue outside the units that counts as one of them, as
# pairs of module and pattern. It is empty: the late merge pairs and their
# registered bounds lie inside pd_side_queue, and a cell inside a kept unit
# counts as that unit's whatever the patterns say.
BOUNDARY_UNITS  := pd_timebase pd_ingress pd_checker pd_trigger pd_stats pd_qualifier pd_trace_fifo \
  pd_codec pd_side_queue pd_merger pd_packer pd_trace_buffer pd_axi_drain pd_regs
BOUNDARY_BESIDE :=
boundary_build   = $(if $(filter file,$(origin SYNTH_BUILD)),reduced,$(SYNTH_BUILD))
BOUNDARY_DIR     = $(BUILD)/synth-boundaries-$(boundary_build)

synth-boundaries: check-rtl-list check-flow-home
	@test -n "$($(boundary_build).top)" || { echo "synth-boundaries: no build named $(boundary_build) in BUILDS" >&2; exit 1; }
	@mkdir -p $(BOUNDARY_DIR)
	@rm -f $(BOUNDARY_DIR)/boundaries.txt $(BOUNDARY_DIR)/boundary_paths.txt
	@{ awk -f dv/flist.awk $(RTL_FLIST); for file in $($(boundary_build).wrapper); do echo $$file; done; } \
	  > $(BOUNDARY_DIR)/sources.f
	@echo "synth-boundaries: $(boundary_build) build ($($(boundary_build).top)), units kept in place"
	@SYNTH_TOP=$($(boundary_build).top) \
	SYNTH_OUT=$(BOUNDARY_DIR) \
	SYNTH_SOURCES="$$(cat $(BOUNDARY_DIR)/sources.f)" \
	SYNTH_SDC=$(SDC_FILE) \
	SYNTH_LIBS="$(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)" \
	SYNTH_LEFS="$(TECH_LEF) $(SC_LEF) $(ADDITIONAL_LEFS)" \
	SYNTH_DONT_USE="$(DONT_USE_CELLS)" \
	SYNTH_KEEP="$(sort $(BOUNDARY_UNITS) $($(boundary_build).keep))" \
	SYNTH_BOUNDARIES="$(BOUNDARY_UNITS)" \
	SYNTH_BOUNDARY_BESIDE="$(BOUNDARY_BESIDE)" \
	SYNTH_THREADS=$(SYNTH_THREADS) \
	TMPDIR=/tmp \
	$(synth_boundaries_command) 2>&1 | tee $(BOUNDARY_DIR)/synth.log
	@$(boundary_summary) $(BOUNDARY_DIR)/boundary_paths.txt > $(BOUNDARY_DIR)/boundaries.txt
	@cat $(BOUNDARY_DIR)/boundaries.txt

# inexact events of the top-k unit on its worst-case stream
topk-inexact:
	@mkdir -p $(TEST_DIR)
	@grep -E '^topk_worst ' dv/tests/topk.list > $(TEST_DIR)/topk_worst.list
	@$(MAKE) --no-print-directory test TEST_LISTS=$(TEST_DIR)/topk_worst.list TEST_TOOLS=sim
	@grep -h "^worst case" $(TEST_DIR)/topk_worst/sim.log

# trigger-out latency, as printed by the sequencer's bring-up test
trig-latency:
	@$(MAKE) --no-print-directory test TEST_LISTS=dv/tests/trigger.list TEST_TOOLS=sim
	@grep -h "trigger latency" $(TEST_DIR)/trig_bringup/sim.log

# C reference models
CMODEL_DIR    := dv/model
CMODEL_TESTS  := $(sort $(wildcard $(CMODEL_DIR)/test_*.c))
CMODEL_SOURCES = $(filter-out $(CMODEL_TESTS),$(wildcard $(CMODEL_DIR)/*.c))

cmodel-test:
	@test -n "$(CMODEL_TESTS)" || { echo "cmodel-test: no $(CMODEL_DIR)/test_*.c found" >&2; exit 1; }
	@mkdir -p $(BUILD)/cmodel
	@failed=0; \
	for test in $(CMODEL_TESTS); do \
	  name=$$(basename $$test .c); \
	  if ! $(CC) $(C_FLAGS) -o $(BUILD)/cmodel/$$name $$test $(CMODEL_SOURCES) -lm > $(BUILD)/cmodel/$$name.log 2>&1; then \
	    echo "FAIL $$name (build error, see $(BUILD)/cmodel/$$name.log)"; failed=1; \
	  elif ! timeout $(TEST_TIMEOUT) $(BUILD)/cmodel/$$name >> $(BUILD)/cmodel/$$name.log 2>&1; then \
	    echo "FAIL $$name (see $(BUILD)/cmodel/$$name.log)"; failed=1; \
	  else \
	    echo "PASS $$name"; \
	  fi; \
	done; \
	exit $$failed

# The two compression tests of dv/tests/top.list, run alone. Their logs give
# the ratio over every byte written to the buffer, and a ratio below its
# target fails the test.
compression:
	@mkdir -p $(BUILD)
	@grep -E '^top_codec_compression_' dv/tests/top.list > $(BUILD)/compression.list
	@$(MAKE) --no-print-directory test TEST_LISTS=$(BUILD)/compression.list
	@grep -h '^compression ' $(BUILD)/test/top_codec_compression_*/*.log

clean:
	rm -rf $(BUILD)

.PHONY: help check-rtl-list check-verilator check-flow-home lint elab synth synth-boundaries synth-unit topk-inexact trig-latency \
  cmodel-test compression pnr coverage formal mutants clean
