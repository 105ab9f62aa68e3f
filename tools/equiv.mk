EQCHECK ?= eqcheck

# EQUIVALENCE
# Each block is proved in two jobs that chain. The first proves the netlist of
# synthesis against a reference written from the RTL, with the stages of that
# run as hints. The stages end at the netlist of synthesis, so the second job
# proves the routed netlist against it register by register, which leaves the
# buffers, sizing and clock tree of the layout.
#
# The checker refuses inputs in its working folder, so they lie one folder
# below it. A unit without registers has no clock, and naming one is refused.
# Only exit 0 passes. Exit 2 (no answer) fails like a difference does.
EQUIV_DIR := $(WORK_DIR)/equiv
EQUIV_THREADS ?= 4
EQUIV_WALL ?= 3600

equiv_top = $(notdir $(1))
comma := ,
space := $(subst ,, )
equiv_libs = '$(subst $(space),'$(comma) ',$(abspath $(SYNTH_LIBS)))'

# Job file: folder, top, input lines, claim lines
define equiv_job
	@printf '%s\n' \
	  "input_paths:" \
	  $(3) \
	  "verilog_design1_top: '$(2)'" \
	  "verilog_design2_top: '$(2)'" \
	  "liberty_files: [$(equiv_libs)]" \
	  $(4) \
	  "threads: $(EQUIV_THREADS)" \
	  "budget_wall_s: $(EQUIV_WALL)" \
	  "report_json: 'report.json'" \
	  > $(1)/job.yaml
	@if grep -q '^ *input clk_i;' $(1)/in/net.v; then echo "clock: ['clk_i']" >> $(1)/job.yaml; fi
endef

# Run one job and print its verdict and wall time; anything but exit 0 fails
define equiv_run
	@cd $(1) && start=$$(date +%s); $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; status=$$?; \
	  echo "equivalence: $(2), exit $$status after $$(( $$(date +%s) - start )) s"; \
	  if [ $$status -ne 0 ]; then tail -n 3 eqcheck.log; exit 1; fi
endef

# Claims of the two jobs
# At the top the second stage of the reset synchronizer clears every other
# register. With registers matched freely it has no partner of its own, and the
# guard against pulses on clocks and clears then stops the first job without an
# answer (control-hazard), so the guard is off there. In its place a script
# checks that every clock and clear pin of the netlist is driven from its port,
# a tie cell or the synchronizer through buffers and inverters alone. The
# second job keeps the guard for the reset and clock trees of the layout.
equiv_synth_inputs = "  - ['in/ref.v', 'in/ref.v.boxes']" "  - ['in/net.v', 'in/ref.v.boxes']"
equiv_synth_claim = "mode: replace" "golden_x: free" "coarse_cells: true" \
                    "hints: ['$(abspath $(SYNTH_DIR)/$*/stages)']" \
                    $(if $(filter $(TOP),$(call equiv_top,$*)),"control_rule: off")
equiv_route_inputs = "  - ['in/syn.v']" "  - ['in/net.v']"
equiv_route_claim = "mode: strict"

# The first job needs only synthesis, so it can run beside the layout. The
# second checks that the layout read the netlist that the first job proved.
$(EQUIV_DIR)/%/synth/pass: $(SYNTH_DIR)/%/run.ok
	@rm -rf $(@D)
	@mkdir -p $(@D)/in
	@echo "equivalence: $* synthesis against RTL"
	@$(GATESYN) ref --top $(call equiv_top,$*) \
	  $(shell sed -n 's/^parameter /-G/p' $(SYNTH_DIR)/$*/parameters.txt) \
	  $(addprefix --lib ,$(SYNTH_LIBS)) -o $(@D)/in/ref.v -F $(SYNTH_LIST) > $(@D)/ref.log 2>&1
	@cp $(SYNTH_DIR)/$*/$(call equiv_top,$*).v $(@D)/in/net.v
	$(if $(filter $(TOP),$(call equiv_top,$*)),@$(PYTHON) dv/gates/control_pins.py --netlist $(@D)/in/net.v)
	$(call equiv_job,$(@D),$(call equiv_top,$*),$(equiv_synth_inputs),$(equiv_synth_claim))
	$(call equiv_run,$(@D),$* synthesis against RTL)
	@touch $@

$(EQUIV_DIR)/%/route/pass: $(PNR_DIR)/%/flow.ok
	@rm -rf $(@D)
	@mkdir -p $(@D)/in
	@echo "equivalence: $* layout against synthesis"
	@cmp -s $(SYNTH_DIR)/$*/$(call equiv_top,$*).v $(call pnr_results,$*)/1_2_yosys.v \
	  || (echo "equivalence: $* was laid out from another netlist"; exit 1)
	@cp $(call pnr_results,$*)/1_2_yosys.v $(@D)/in/syn.v
	@cp $(call pnr_results,$*)/6_final.v $(@D)/in/net.v
	$(call equiv_job,$(@D),$(call equiv_top,$*),$(equiv_route_inputs),$(equiv_route_claim))
	$(call equiv_run,$(@D),$* layout against synthesis)
	@touch $@

.PRECIOUS: $(EQUIV_DIR)/%/synth/pass $(EQUIV_DIR)/%/route/pass

$(EQUIV_DIR)/%/equiv.ok: $(EQUIV_DIR)/%/synth/pass $(EQUIV_DIR)/%/route/pass
	@touch $@
