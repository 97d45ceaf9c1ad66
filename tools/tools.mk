# Commands of the team's tools: gatesyn for synthesis and the elaboration
# checks, poppy as the simulator, laypnr as the router and eqcheck for
# equivalence. The Makefile reaches them only through the names below.

SYNTH_TOOL  ?= gatesyn
SIM_TOOL    ?= poppy
ROUTER_TOOL ?= laypnr
EQUIV_TOOL  ?= eqcheck

TEAM_TOOLS := $(SYNTH_TOOL) $(SIM_TOOL) $(ROUTER_TOOL) $(EQUIV_TOOL)

# simulator
# $(1) top, $(2) flat file list, $(3) C sources, $(4) seed, $(5) plusargs
SIM_THREADS ?= 1
sim_command = $(SIM_TOOL) sim --threads $(SIM_THREADS) -f $(2) $(3) \
  --top $(1) --seed $(4) $(call sim_random_start,$(5),$(4)) $(5)

# A test marked +random_init starts pd_top, or the module named as in
# +random_init=MODULE, from values drawn from its seed, in two states.
sim_random_start = $(if $(filter +random_init +random_init=%,$(1)),\
  --two-state=random:$(2) --two-state-module \
  $(or $(patsubst +random_init=%,%,$(filter +random_init=%,$(1))),pd_top))

# lines by which the simulator reports $error, $fatal and failed assertions
SIM_ERROR_LINES := ^(ERROR|FATAL):

# elaboration checks
# $(1) top, $(2) sources, $(3) port declarations of the macros
# --portable also judges logic that no output reads, and --no-guess turns
# every guess of the reader into an error.
elab_command = $(SYNTH_TOOL) --no-guess lint --top $(1) --rules chip \
  --no-latches --portable --clock clk_i --reset rst_ni --ours $(3) $(2)

# Memories over 4,096 bits, which the flow refuses, may sit only in the RAM
# wrapper. The design is read as gatesyn reads arrays and as Yosys does
# (--names slang, which takes more arrays for memories), with the wrapper as
# a black box, and the flattened design is dumped. A dump without its header
# or a module counts as a failed check.
# $(1) top, $(2) sources, $(3) RAM wrapper module, $(4) dump prefix
elab_memory_command = for names in verilog slang; do \
    $(SYNTH_TOOL) --top $(1) --names $$names --blackbox $(3) \
      --stop-after flat --dump flat=$(4).$$names.wir $(2) || exit 1; \
    awk -v limit=4096 -v names=$$names \
      '$$1 == "wir" { header = 1 } \
       $$1 == "module" { modules++ } \
       $$1 == "mem" && $$3 * $$4 > limit { print "memory " $$2 " of " $$3 * $$4 " bits (" names " reading)"; over++ } \
       END { if (!header || !modules) { print "unreadable dump"; exit 1 } exit over > 0 }' \
      $(4).$$names.wir || exit 1; \
  done

# synthesis
# The script takes its inputs from SYNTH_* variables in the environment.
SYNTH_THREADS ?= $(JOBS)
synth_command = $(SYNTH_TOOL) --no-guess tools/synth.tcl

# The boundary run keeps every unit in place. The register block's request
# copies, which carry keep, are then its output ports and lose their own
# names (OUT-027), which changes nothing that is timed.
synth_boundaries_command = $(SYNTH_TOOL) --no-guess --allow OUT-027 tools/synth.tcl

# The boundary run writes every crossing endpoint into boundary_paths.txt,
# and the summary is made from that file.
boundary_summary = awk -f tools/boundaries.awk

tool-versions:
	@for tool in $(TEAM_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "$$tool: not found" >&2; exit 1; }; \
	done
	@$(SYNTH_TOOL) --version 2> /dev/null | head -n 1
	@$(ROUTER_TOOL) -version 2> /dev/null | head -n 1
	@$(SIM_TOOL) --version 2> /dev/null | head -n 1
	@$(EQUIV_TOOL) --version 2> /dev/null | head -n 1

.PHONY: tool-versions
