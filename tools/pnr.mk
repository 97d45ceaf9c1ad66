# Layout of the design's units. Each unit is synthesized by gatesyn and laid
# out by the stock flow of OpenROAD-flow-scripts with laypnr in place of
# openroad, and eqcheck proves its routed netlist against its RTL. Units run
# one after another.

UNITS      ?= pd_timebase pd_axi_drain_default pd_codec pd_topk_k64 pd_packer_default pd_ingress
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
	SYNTH_LIBS="$(WC_NLDM_LIB_FILES)" \
	SYNTH_LEFS="$(TECH_LEF) $(SC_LEF)" \
	SYNTH_DONT_USE="$(DONT_USE_CELLS)" \
	SYNTH_THREADS=$(PNR_CORES) \
	TMPDIR=/tmp \
	$(synth_command) > $(UNIT_DIR)/synth/synth.log 2>&1 || \
	  { tail -n 20 $(UNIT_DIR)/synth/synth.log >&2; echo "pnr: $(PNR_UNIT) synthesis failed" >&2; exit 1; }
	@grep -E '^(cells|registers|worst slack) ' $(UNIT_DIR)/synth/results.txt | sed 's/^/  synthesis /'

# The flow's own make runs in a clean environment of make variables, so that
# none of this make's command line reaches it.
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

# figures at the slow and fast corners, the routing checked once
PNR_RESULTS = $(UNIT_DIR)/flow/results/asap7/$(PNR_UNIT)/base
BC_NLDM_LIB_FILES = $(subst _SS_,_FF_,$(WC_NLDM_LIB_FILES))

pnr-report:
	@PNR_RESULTS=$(PNR_RESULTS) PNR_SDC=$(PNR_SDC) PNR_CORNER=WC PNR_LIBS="$(WC_NLDM_LIB_FILES)" \
	PNR_LAYOUT_CHECKS=1 PNR_DRC_REPORT=$(UNIT_DIR)/drc.rpt \
	  $(ROUTER_TOOL) -exit tools/pnr_report.tcl > $(UNIT_DIR)/report_wc.log 2>&1 || \
	  { tail -n 20 $(UNIT_DIR)/report_wc.log >&2; echo "pnr: $(PNR_UNIT) report failed" >&2; exit 1; }
	@PNR_RESULTS=$(PNR_RESULTS) PNR_SDC=$(PNR_SDC) PNR_CORNER=BC PNR_LIBS="$(BC_NLDM_LIB_FILES)" \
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
pnr_quoted = $(subst $(eval) ,$(comma) ,$(foreach word,$(1),'$(word)'))
comma := ,

pnr-equiv:
	@rm -rf $(UNIT_DIR)/equiv
	@mkdir -p $(UNIT_DIR)/equiv/in
	@$(SYNTH_TOOL) ref --top $(PNR_UNIT) $(addprefix --lib ,$(WC_NLDM_LIB_FILES)) \
	  -o $(UNIT_DIR)/equiv/in/ref.v --findings $(UNIT_DIR)/equiv/in/ref.found \
	  $$(cat $(UNIT_DIR)/sources.f) > $(UNIT_DIR)/equiv/ref.log 2>&1 || \
	  { tail -n 20 $(UNIT_DIR)/equiv/ref.log >&2; echo "pnr: $(PNR_UNIT) reference failed" >&2; exit 1; }
	@cp $(PNR_RESULTS)/6_final.v $(UNIT_DIR)/equiv/in/net.v
	@cp -r $(UNIT_DIR)/synth/stages $(UNIT_DIR)/equiv/in/stages
	@sed -e 's|@TOP@|$(PNR_UNIT)|' -e "s|@LIBS@|$(call pnr_quoted,$(abspath $(WC_NLDM_LIB_FILES)))|" \
	  -e 's|@BUDGET@|$(PNR_EQUIV_BUDGET)|' tools/pnr_equiv.yaml > $(UNIT_DIR)/equiv/job.yaml
	@cd $$(realpath $(UNIT_DIR)/equiv) || exit 1; \
	  status=0; \
	  $(EQUIV_TOOL) --config job.yaml > run.log 2>&1 || status=$$?; \
	  verdict=$$(grep -o 'Verdict: .*' run.log | tail -n 1 || true); \
	  if [ $$status -eq 0 ]; then result=PASS; else result="FAIL (exit $$status)"; fi; \
	  echo "$(PNR_UNIT) equivalence $$result $${verdict:-no verdict line}" | cut -c 1-240 >> ../result.txt; \
	  tail -n 1 ../result.txt; \
	  exit $$status

# tb_fifo on the synthesized netlists of its three FIFOs, every register of
# the cell models starting at x
PNR_XCHECK_DIR    := $(PNR_DIR)/xcheck
PNR_XCHECK_DEPTHS := 1 3 4
PNR_CELL_MODELS    = $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v
PNR_XCHECK_SEED   ?= 1

pnr-xcheck: check-flow-home
	@mkdir -p $(PNR_XCHECK_DIR)
	@awk -f dv/flist.awk $(RTL_FLIST) > $(PNR_XCHECK_DIR)/sources.f
	@for depth in $(PNR_XCHECK_DEPTHS); do \
	  top=pd_fifo_d$$depth; mkdir -p $(PNR_XCHECK_DIR)/$$top; \
	  SYNTH_TOP=$$top \
	  SYNTH_OUT=$(PNR_XCHECK_DIR)/$$top \
	  SYNTH_SOURCES="$$(cat $(PNR_XCHECK_DIR)/sources.f) syn/$$top.sv" \
	  SYNTH_SDC=$(PNR_SDC) \
	  SYNTH_LIBS="$(WC_NLDM_LIB_FILES)" \
	  SYNTH_LEFS="$(TECH_LEF) $(SC_LEF)" \
	  SYNTH_DONT_USE="$(DONT_USE_CELLS)" \
	  SYNTH_THREADS=1 \
	  TMPDIR=/tmp \
	  $(synth_command) > $(PNR_XCHECK_DIR)/$$top/synth.log 2>&1 || \
	    { tail -n 20 $(PNR_XCHECK_DIR)/$$top/synth.log >&2; echo "pnr-xcheck: $$top synthesis failed" >&2; exit 1; }; \
	  echo "pnr-xcheck: $$top $$(grep -E '^(cells|registers) ' $(PNR_XCHECK_DIR)/$$top/results.txt | tr '\n' ' ')"; \
	done
	@{ printf '%s\n' $(PNR_CELL_MODELS); \
	  for depth in $(PNR_XCHECK_DEPTHS); do echo $(PNR_XCHECK_DIR)/pd_fifo_d$$depth/pd_fifo_d$$depth.v; done; \
	  echo dv/tb/pd_fifo_netlist.sv; echo dv/tb/tb_fifo.sv; } > $(PNR_XCHECK_DIR)/netlist.f
	@status=0; \
	$(SIM_TOOL) sim --threads 1 -nospecify -f $(PNR_XCHECK_DIR)/netlist.f --top tb_fifo \
	  --seed $(PNR_XCHECK_SEED) > $(PNR_XCHECK_DIR)/sim.log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ] || grep -qE '$(SIM_ERROR_LINES)' $(PNR_XCHECK_DIR)/sim.log || \
	  ! grep -q '^tb_fifo: PASS' $(PNR_XCHECK_DIR)/sim.log; then \
	  grep -E '$(SIM_ERROR_LINES)' $(PNR_XCHECK_DIR)/sim.log | head -n 10 >&2 || true; \
	  echo "pnr-xcheck: FAIL tb_fifo on the netlists (see $(PNR_XCHECK_DIR)/sim.log)"; exit 1; \
	fi; \
	grep '^tb_fifo:' $(PNR_XCHECK_DIR)/sim.log; \
	echo "pnr-xcheck: PASS tb_fifo on the netlists"

.PHONY: pnr-xcheck pnr pnr-unit pnr-synth pnr-flow pnr-report pnr-equiv
