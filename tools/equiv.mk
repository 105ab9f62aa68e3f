EQCHECK ?= eqcheck

# EQUIVALENCE
# Each routed netlist is proved against a reference written from the RTL, with
# the stages of its synthesis run as hints. The checker refuses inputs in its
# working folder, so they lie one folder below it. A unit without registers
# has no clock, and naming one is refused.
EQUIV_DIR := $(WORK_DIR)/equiv
EQUIV_THREADS ?= 4
EQUIV_WALL ?= 3600

equiv_top = $(notdir $(1))
comma := ,
space := $(subst ,, )

$(EQUIV_DIR)/%/equiv.ok: $(PNR_DIR)/%/flow.ok
	@rm -rf $(@D)
	@mkdir -p $(@D)/in
	@echo "equivalence: $*"
	@$(GATESYN) ref --top $(call equiv_top,$*) \
	  $(shell sed -n 's/^parameter /-G/p' $(SYNTH_DIR)/$*/parameters.txt) \
	  $(addprefix --lib ,$(SYNTH_LIBS)) -o $(@D)/in/ref.v -F $(SYNTH_LIST) > $(@D)/ref.log 2>&1
	@cp $(call pnr_results,$*)/6_final.v $(@D)/in/net.v
	@printf '%s\n' \
	  "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" \
	  "  - ['in/net.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$(call equiv_top,$*)'" \
	  "verilog_design2_top: '$(call equiv_top,$*)'" \
	  "liberty_files: ['$(subst $(space),'$(comma) ',$(abspath $(SYNTH_LIBS)))']" \
	  "mode: replace" \
	  "golden_x: free" \
	  "coarse_cells: true" \
	  "hints: ['$(abspath $(SYNTH_DIR)/$*/stages)']" \
	  "threads: $(EQUIV_THREADS)" \
	  "budget_wall_s: $(EQUIV_WALL)" \
	  "report_json: 'report.json'" \
	  > $(@D)/job.yaml
	@if grep -q '^ *input clk_i;' $(@D)/in/net.v; then echo "clock: ['clk_i']" >> $(@D)/job.yaml; fi
	@cd $(@D) && if $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; then touch equiv.ok; \
	  else echo "equivalence: $* failed, exit $$?"; tail -n 3 eqcheck.log; fi
