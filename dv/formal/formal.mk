# Proofs of dv/formal/*.sby and a random run of each harness in the
# simulator, where the same properties are checked as concurrent assertions.
# A proof passes only when sby reports PASS within FORMAL_TIMEOUT, and a
# simulation only when it exits 0, logs no error and prints its closing line.

FORMAL_DIR     := $(BUILD)/formal
FORMAL_TIMEOUT ?= 600
SBY            ?= sby

# proof: its sby file and task
FORMAL_PROOFS := fifo_depth3 fifo_depth4 merge_pair merge_node merge_node_direct merge_node_reach merge_node_direct_reach axi_limits axi_beats axi_reach ingress ingress_reach
fifo_depth3.sby  := dv/formal/fv_fifo.sby
fifo_depth3.task := depth3
fifo_depth4.sby  := dv/formal/fv_fifo.sby
fifo_depth4.task := depth4
merge_pair.sby   := dv/formal/fv_merge_pair.sby
merge_node.sby   := dv/formal/fv_merge_node.sby
merge_node.task  := registered
merge_node_direct.sby  := dv/formal/fv_merge_node.sby
merge_node_direct.task := direct
merge_node_reach.sby  := dv/formal/fv_merge_node.sby
merge_node_reach.task := registered_reach
merge_node_direct_reach.sby  := dv/formal/fv_merge_node.sby
merge_node_direct_reach.task := direct_reach
axi_limits.sby   := dv/formal/fv_axi_drain.sby
axi_limits.task  := limits
axi_beats.sby    := dv/formal/fv_axi_drain.sby
axi_beats.task   := beats
axi_reach.sby    := dv/formal/fv_axi_drain.sby
axi_reach.task   := reach
ingress.sby      := dv/formal/fv_ingress.sby
ingress.task     := check
ingress_reach.sby  := dv/formal/fv_ingress.sby
ingress_reach.task := reach

# simulation: its file list, top and seed
FORMAL_SIMS := fifo merge_pair merge_node axi_drain ingress
fifo.sim_flist := dv/formal/fv_fifo.f
fifo.sim_top   := tb_fv_fifo
fifo.sim_seed  := 1
merge_pair.sim_flist := dv/formal/fv_merge_pair.f
merge_pair.sim_top   := tb_fv_merge_pair
merge_pair.sim_seed  := 1
merge_node.sim_flist := dv/formal/fv_merge_node.f
merge_node.sim_top   := tb_fv_merge_node
merge_node.sim_seed  := 1
axi_drain.sim_flist  := dv/formal/fv_axi_drain.f
axi_drain.sim_top    := tb_fv_axi_drain
axi_drain.sim_seed   := 1
ingress.sim_flist    := dv/formal/fv_ingress.f
ingress.sim_top      := tb_fv_ingress
ingress.sim_seed     := 1

FORMAL_RESULTS := $(FORMAL_PROOFS:%=$(FORMAL_DIR)/%.proof) $(FORMAL_SIMS:%=$(FORMAL_DIR)/%.sim)

formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_RESULTS)
	@$(MAKE) --no-print-directory -j$(JOBS) formal-summary

formal-summary: $(FORMAL_RESULTS)
	@printf '%-22s %-16s %-12s %-8s %s\n' check engine depth result seconds
	@failed=0; \
	for result in $(FORMAL_RESULTS); do \
	  name=$$(basename $$result); \
	  if [ -s $$result ]; then line=$$(cat $$result); else line="$${name%.*} - - MISSING -"; fi; \
	  set -- $$line; \
	  printf '%-22s %-16s %-12s %-8s %s\n' "$$1" "$${2//_/ }" "$${3//_/ }" "$$4" "$$5"; \
	  [ "$$4" = PASS ] || failed=$$((failed + 1)); \
	done; \
	if [ $$failed -ne 0 ]; then echo "formal: $$failed of $(words $(FORMAL_RESULTS)) checks did not pass" >&2; exit 1; fi

# The engine and depth are read from the task's own configuration as sby
# wrote it. A prove-mode task is complete, a bmc task is bounded by its depth,
# and a cover task passes when every cover is reached within its depth.
$(FORMAL_DIR)/%.proof:
	@rm -rf $(FORMAL_DIR)/$*
	@start=$$(date +%s); status=0; \
	TMPDIR=$${TMPDIR:-/tmp} timeout $(FORMAL_TIMEOUT) $(SBY) -f $($*.sby) $($*.task) -d $(FORMAL_DIR)/$* \
	  > $(FORMAL_DIR)/$*.log 2>&1 || status=$$?; \
	seconds=$$(($$(date +%s) - start)); \
	config=$(FORMAL_DIR)/$*/config.sby; \
	result=$$(awk 'NR == 1 { print $$1 }' $(FORMAL_DIR)/$*/status 2> /dev/null || true); \
	if [ $$status -eq 124 ]; then result=TIMEOUT; elif [ -z "$$result" ]; then result="ERROR"; fi; \
	[ $$status -eq 0 ] || [ "$$result" != PASS ] || result="EXIT_$$status"; \
	engine=$$(awk '/^\[/ { section = $$0; next } section == "[engines]" && NF { $$1 = $$1; gsub(/ /, "_"); print; exit }' $$config 2> /dev/null || true); \
	depth=$$(awk '/^\[/ { section = $$0; next } \
	  section == "[options]" && $$1 == "mode" { mode = $$2 } \
	  section == "[options]" && $$1 == "depth" { depth = $$2 } \
	  END { if (mode == "prove") print "full"; else if (mode == "bmc") print "bounded_" (depth ? depth : 20); \
	    else if (mode == "cover") print "cover_" (depth ? depth : 20) }' $$config 2> /dev/null || true); \
	echo "$* $${engine:--} $${depth:--} $$result $$seconds" > $@

$(FORMAL_DIR)/%.sim:
	@mkdir -p $(FORMAL_DIR)
	@start=$$(date +%s); status=0; \
	timeout $(TEST_TIMEOUT) $(call sim_command,$($*.sim_top),$($*.sim_flist),,$($*.sim_seed),) \
	  > $(FORMAL_DIR)/$*.sim.log 2>&1 || status=$$?; \
	seconds=$$(($$(date +%s) - start)); \
	if [ $$status -eq 124 ]; then result=TIMEOUT; \
	elif [ $$status -ne 0 ]; then result="EXIT_$$status"; \
	elif grep -qE '$(SIM_ERROR_LINES)' $(FORMAL_DIR)/$*.sim.log; then result=ERROR; \
	elif ! grep -q '^$($*.sim_top): ' $(FORMAL_DIR)/$*.sim.log; then result=UNFINISHED; \
	else result=PASS; fi; \
	echo "$*_sim simulator seed_$($*.sim_seed) $$result $$seconds" > $@

.PHONY: formal formal-summary
