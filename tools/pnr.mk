# Layout of the design's units. Each unit is synthesized by gatesyn and laid
# out by the stock flow of OpenROAD-flow-scripts with laypnr in place of
# openroad, and eqcheck proves its routed netlist against its RTL. Units run
# one after another.

UNITS      ?= pd_timebase pd_axi_drain_default pd_codec pd_topk_k64 pd_packer_default pd_ingress \
  pd_regs_default pd_trace_fifo_qual pd_side_queue_default pd_stats pd_checker_reduced pd_merge_viol_default
PNR_DIR    := $(BUILD)/pnr
PNR_CONFIG := syn/pnr/config.mk
PNR_SDC    := $(SDC_FILE)
PNR_CORES  ?= 3

# A unit with a wrapper in syn/ is read through it.
pnr_unit_dir = $(PNR_DIR)/$(1)
pnr_sources  = { awk -f dv/flist.awk $(RTL_FLIST); if [ -f syn/$(1).sv ]; then echo syn/$(1).sv; fi; }

pnr: check-rtl-list check-flow-home
	@for tool in $(SYNTH_TOOL) $(ROUTER_TOOL) $(EQUIV_TOOL); do \
	  command -v $$tool > /dev/null || { echo "$$tool: not found" >&2; exit 1; }; \
	done
	@status=0; \
	for unit in $(UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || status=1; \
	done; \
	echo "pnr summary"; \
	for unit in $(UNITS); do \
	  if [ -f $(PNR_DIR)/$$unit/result.txt ]; then cat $(PNR_DIR)/$$unit/result.txt; \
	  else echo "$$unit FAIL (no result)"; fi; \
	done; \
	exit $$status

pnr-unit:
	@$(MAKE) --no-print-directory pnr-synth
	@$(MAKE) --no-print-directory pnr-flow
	@status=0; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	$(MAKE) --no-print-directory pnr-equiv || status=1; \
	exit $$status

UNIT_DIR = $(call pnr_unit_dir,$(PNR_UNIT))

# synthesis, with the inner stages kept for the equivalence check
pnr-synth:
	@test -n "$(PNR_UNIT)" || { echo "pnr-unit: PNR_UNIT is not set" >&2; exit 1; }
	@rm -rf $(UNIT_DIR)
	@mkdir -p $(UNIT_DIR)/synth
	@$(call pnr_sources,$(PNR_UNIT)) > $(UNIT_DIR)/sources.f
	@echo "pnr: $(PNR_UNIT) synthesis"
	@SYNTH_TOP=$(PNR_UNIT) \
	SYNTH_OUT=$(UNIT_DIR)/synth \
	SYNTH_STAGES=$(UNIT_DIR)/synth/stages \
	SYNTH_SOURCES="$$(cat $(UNIT_DIR)/sources.f)" \
	SYNTH_SDC=$(PNR_SDC) \
	SYNTH_LIBS="$(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)" \
	SYNTH_LEFS="$(TECH_LEF) $(SC_LEF) $(ADDITIONAL_LEFS)" \
	SYNTH_DONT_USE="$(DONT_USE_CELLS)" \
	SYNTH_THREADS=$(PNR_CORES) \
	TMPDIR=/tmp \
	$(synth_command) > $(UNIT_DIR)/synth/synth.log 2>&1 || \
	  { tail -n 20 $(UNIT_DIR)/synth/synth.log >&2; echo "pnr: $(PNR_UNIT) synthesis failed" >&2; exit 1; }
	@grep -E '^(cells|registers|worst slack) ' $(UNIT_DIR)/synth/results.txt | sed 's/^/  synthesis /'

# The flow's own make runs in a clean environment of make variables, so that
# none of this make's command line reaches it. The flow hands the constraints
# from step to step in SDC files that it writes itself, and its first read
# only warns on a line that names nothing, so the clock margins are looked
# for in its last file.
pnr-flow:
	@echo "pnr: $(PNR_UNIT) layout (log $(UNIT_DIR)/flow.log)"
	@MAKEFLAGS= MAKELEVEL= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  WORK_HOME=$(abspath $(UNIT_DIR)/flow) \
	  OPENROAD_EXE=$$(command -v $(ROUTER_TOOL)) \
	  NUM_CORES=$(PNR_CORES) \
	  PNR_UNIT=$(PNR_UNIT) \
	  PNR_NETLIST=$(abspath $(UNIT_DIR)/synth/$(PNR_UNIT).v) \
	  > $(UNIT_DIR)/flow.log 2>&1 || \
	  { tail -n 30 $(UNIT_DIR)/flow.log >&2; echo "pnr: $(PNR_UNIT) layout failed" >&2; exit 1; }
	@for command in set_clock_uncertainty set_clock_transition; do \
	  given=$$(grep -c "^$$command " $(PNR_SDC)); \
	  kept=$$(grep -c "^$$command " $(PNR_RESULTS)/6_final.sdc); \
	  if [ "$$kept" -lt "$$given" ]; then \
	    echo "pnr: $(PNR_UNIT) layout kept $$kept of $$given $$command lines of $(PNR_SDC)" >&2; exit 1; \
	  fi; \
	done

# figures at the slow and fast corners, the routing checked once
PNR_RESULTS = $(UNIT_DIR)/flow/results/asap7/$(PNR_UNIT)/base
BC_NLDM_LIB_FILES = $(subst _SS_,_FF_,$(WC_NLDM_LIB_FILES))

pnr-report:
	@PNR_RESULTS=$(PNR_RESULTS) PNR_SDC=$(PNR_SDC) PNR_CORNER=WC PNR_LIBS="$(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)" \
	PNR_LAYOUT_CHECKS=1 PNR_DRC_REPORT=$(UNIT_DIR)/drc.rpt \
	  $(ROUTER_TOOL) -exit tools/pnr_report.tcl > $(UNIT_DIR)/report_wc.log 2>&1 || \
	  { tail -n 20 $(UNIT_DIR)/report_wc.log >&2; echo "pnr: $(PNR_UNIT) report failed" >&2; exit 1; }
	@PNR_RESULTS=$(PNR_RESULTS) PNR_SDC=$(PNR_SDC) PNR_CORNER=BC PNR_LIBS="$(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)" \
	  $(ROUTER_TOOL) -exit tools/pnr_report.tcl > $(UNIT_DIR)/report_bc.log 2>&1 || \
	  { tail -n 20 $(UNIT_DIR)/report_bc.log >&2; echo "pnr: $(PNR_UNIT) report failed" >&2; exit 1; }
	@grep -h '^figure ' $(UNIT_DIR)/report_wc.log $(UNIT_DIR)/report_bc.log | cut -d' ' -f2- > $(UNIT_DIR)/figures.txt
	@awk -v unit=$(PNR_UNIT) -f tools/pnr_check.awk $(UNIT_DIR)/figures.txt > $(UNIT_DIR)/result.txt || \
	  { cat $(UNIT_DIR)/result.txt; exit 1; }
	@cat $(UNIT_DIR)/result.txt

# The routed netlist against a reference written from the RTL, after one
# clock of reset, with the stages of synthesis as hints. The checker wants
# its inputs one folder below the real folder that it runs in. Only exit 0
# is a pass; 2 (no answer) fails like a difference.
PNR_EQUIV_BUDGET ?= 1800
# the reduced checker has taken up to 42 minutes to prove, past the default
PNR_EQUIV_BUDGET_pd_checker_reduced := 5400
pnr_quoted = $(subst $(eval) ,$(comma) ,$(foreach word,$(1),'$(word)'))
comma := ,

pnr-equiv:
	@rm -rf $(UNIT_DIR)/equiv
	@mkdir -p $(UNIT_DIR)/equiv/in
	@$(SYNTH_TOOL) ref --top $(PNR_UNIT) $(addprefix --lib ,$(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)) \
	  -o $(UNIT_DIR)/equiv/in/ref.v --findings $(UNIT_DIR)/equiv/in/ref.found \
	  $$(cat $(UNIT_DIR)/sources.f) > $(UNIT_DIR)/equiv/ref.log 2>&1 || \
	  { tail -n 20 $(UNIT_DIR)/equiv/ref.log >&2; echo "pnr: $(PNR_UNIT) reference failed" >&2; exit 1; }
	@cp $(PNR_RESULTS)/6_final.v $(UNIT_DIR)/equiv/in/net.v
	@cp -r $(UNIT_DIR)/synth/stages $(UNIT_DIR)/equiv/in/stages
	@sed -e 's|@TOP@|$(PNR_UNIT)|' -e "s|@LIBS@|$(call pnr_quoted,$(abspath $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)))|" \
	  -e 's|@BUDGET@|$(or $(PNR_EQUIV_BUDGET_$(PNR_UNIT)),$(PNR_EQUIV_BUDGET))|' tools/pnr_equiv.yaml > $(UNIT_DIR)/equiv/job.yaml
	@cd $$(realpath $(UNIT_DIR)/equiv) || exit 1; \
	  status=0; \
	  $(EQUIV_TOOL) --config job.yaml > run.log 2>&1 || status=$$?; \
	  verdict=$$(grep -o 'Verdict: .*' run.log | tail -n 1 || true); \
	  if [ $$status -eq 0 ]; then result=PASS; else result="FAIL (exit $$status)"; fi; \
	  echo "$(PNR_UNIT) equivalence $$result $${verdict:-no verdict line}" | cut -c 1-240 >> ../result.txt; \
	  tail -n 1 ../result.txt; \
	  exit $$status

# The equivalence check must find a changed netlist different. A copy of
# the routed netlist of PNR_UNIT gets one cell of another type (instance
# PNR_CHANGE_CELL, which must have the pins of the new type PNR_CHANGE_TO),
# and the job of pnr-equiv runs on it. Only exit 1, a difference, passes.
PNR_CHANGE_BUDGET ?= 1800
PNR_CHANGE_DIR     = $(UNIT_DIR)/change-$(PNR_CHANGE_CELL)

pnr-equiv-change:
	@test -n "$(PNR_UNIT)" -a -n "$(PNR_CHANGE_CELL)" -a -n "$(PNR_CHANGE_TO)" || \
	  { echo "pnr-equiv-change: set PNR_UNIT, PNR_CHANGE_CELL and PNR_CHANGE_TO" >&2; exit 1; }
	@test -f $(UNIT_DIR)/equiv/job.yaml || { echo "pnr-equiv-change: run make pnr UNITS=$(PNR_UNIT) first" >&2; exit 1; }
	@rm -rf $(PNR_CHANGE_DIR)
	@mkdir -p $(PNR_CHANGE_DIR)/in
	@cp -r $(UNIT_DIR)/equiv/in/ref.v $(UNIT_DIR)/equiv/in/ref.v.boxes $(UNIT_DIR)/equiv/in/stages $(PNR_CHANGE_DIR)/in/
	@awk -v cell='$(PNR_CHANGE_CELL)' -v to='$(PNR_CHANGE_TO)' \
	  '$$2 == cell && $$3 ~ /^\(/ { from = $$1; $$1 = "  " to; changed++ } { print } \
	   END { if (changed != 1) { print "pnr-equiv-change: " changed + 0 " instances named " cell > "/dev/stderr"; exit 1 } \
	         print "changed " cell " from " from " to " to > "/dev/stderr" }' \
	  $(UNIT_DIR)/equiv/in/net.v > $(PNR_CHANGE_DIR)/in/net.v
	@sed -e 's|^budget_wall_s: .*|budget_wall_s: $(PNR_CHANGE_BUDGET)|' $(UNIT_DIR)/equiv/job.yaml > $(PNR_CHANGE_DIR)/job.yaml
	@cd $$(realpath $(PNR_CHANGE_DIR)) || exit 1; \
	  status=0; start=$$(date +%s); \
	  $(EQUIV_TOOL) --config job.yaml > run.log 2>&1 || status=$$?; \
	  verdict=$$(grep -o 'Verdict: .*' run.log | tail -n 1 || true); \
	  echo "$(PNR_UNIT) $(PNR_CHANGE_CELL) as $(PNR_CHANGE_TO): exit $$status in $$(( $$(date +%s) - start )) s, $${verdict:-no verdict line}" | cut -c 1-240; \
	  test $$status -eq 1

# One top-level test on the synthesized netlist of the reduced build (make
# synth SYNTH_BUILD=reduced), with the ASAP7 cell models of the flow's
# platform, so that every register starts at x. pd_top is replaced by
# dv/tb/pd_top_netlist.sv, which watches the lines of the kept packer and
# checks the control outputs from the first clock edge in reset on.
PNR_XCHECK_DIR     := $(PNR_DIR)/xcheck
PNR_XCHECK_NETLIST  = $(BUILD)/synth-reduced/pd_top_reduced.v
PNR_XCHECK_TEST    ?= +test=top_random +codec
PNR_XCHECK_SEED    ?= 1
PNR_CELL_MODELS     = $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v

pnr-xcheck: check-flow-home
	@test -f $(PNR_XCHECK_NETLIST) || \
	  { echo "pnr-xcheck: $(PNR_XCHECK_NETLIST) not found, make synth SYNTH_BUILD=reduced writes it" >&2; exit 1; }
	@mkdir -p $(PNR_XCHECK_DIR)
	@packer=$$(awk '$$1 ~ /^pd_packer/ && $$2 != "(" { print $$2; exit }' $(PNR_XCHECK_NETLIST)); \
	test -n "$$packer" || { echo "pnr-xcheck: no kept pd_packer instance in the netlist" >&2; exit 1; }; \
	printf '`define PD_NETLIST_PACKER %s \n' "$$packer" > $(PNR_XCHECK_DIR)/packer.svh; \
	{ printf '%s\n' $(PNR_CELL_MODELS) $(PNR_XCHECK_NETLIST) $(PNR_XCHECK_DIR)/packer.svh; \
	  awk -f dv/flist.awk dv/tb/tb_top_netlist.f; } > $(PNR_XCHECK_DIR)/netlist.f; \
	awk -v mode=c -f dv/flist.awk dv/tb/tb_top_netlist.f > $(PNR_XCHECK_DIR)/sources.c
	@echo "pnr-xcheck: tb_top_reduced $(PNR_XCHECK_TEST) on $(PNR_XCHECK_NETLIST)"
	@status=0; \
	$(SIM_TOOL) sim --threads 1 -nospecify -f $(PNR_XCHECK_DIR)/netlist.f $$(cat $(PNR_XCHECK_DIR)/sources.c) \
	  --top tb_top_reduced --seed $(PNR_XCHECK_SEED) $(PNR_XCHECK_TEST) > $(PNR_XCHECK_DIR)/sim.log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ] || grep -qE '$(SIM_ERROR_LINES)' $(PNR_XCHECK_DIR)/sim.log || \
	  ! grep -q '^TEST PASSED' $(PNR_XCHECK_DIR)/sim.log || ! grep -q '^netlist: control outputs checked' $(PNR_XCHECK_DIR)/sim.log; then \
	  grep -E '$(SIM_ERROR_LINES)' $(PNR_XCHECK_DIR)/sim.log | head -n 10 >&2 || true; \
	  tail -n 5 $(PNR_XCHECK_DIR)/sim.log >&2; \
	  echo "pnr-xcheck: FAIL (exit $$status, see $(PNR_XCHECK_DIR)/sim.log)"; exit 1; \
	fi; \
	grep -E '^(netlist:|traffic:|TEST PASSED)' $(PNR_XCHECK_DIR)/sim.log; \
	echo "pnr-xcheck: PASS"

.PHONY: pnr-xcheck pnr-equiv-change pnr pnr-unit pnr-synth pnr-flow pnr-report pnr-equiv
