LAYPNR ?= laypnr

# LAYOUT
# The stock flow runs each block from syn/config.mk with the router in place of
# openroad. Synthesis makes the netlist, which is put where the flow's own
# synthesis would leave it, and -o keeps the flow from making it again.
PNR_DIR := $(WORK_DIR)/pnr
PNR_THREADS ?= 4
PNR_CONFIG := syn/config.mk
PNR_INPUTS := $(PNR_CONFIG) $(SYNTH_SDC) $(wildcard syn/*.tcl)

# The stock flow is not safe under -j, so it always runs with one job. The
# netlists of synthesis are kept after a layout.
.PRECIOUS: $(SYNTH_DIR)/%/run.ok

pnr_top = $(notdir $(1))
pnr_results = $(abspath $(PNR_DIR))/$(1)/results/asap7/$(notdir $(1))/base

$(PNR_DIR)/%/flow.ok: $(SYNTH_DIR)/%/run.ok $(PNR_INPUTS)
	@rm -rf $(@D)
	@mkdir -p $(call pnr_results,$*)
	@echo "layout: $*"
	@cp $(<D)/$(call pnr_top,$*).v $(call pnr_results,$*)/1_2_yosys.v
	@cp $(SYNTH_SDC) $(call pnr_results,$*)/1_2_yosys.sdc
	@if $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile finish \
	    DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(@D)) \
	    DESIGN_NAME=$(call pnr_top,$*) \
	    SYNTH_NETLIST_FILES=$(call pnr_results,$*)/1_2_yosys.v \
	    OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_THREADS) \
	    -o $(call pnr_results,$*)/1_2_yosys.v -o $(call pnr_results,$*)/1_2_yosys.sdc \
	    > $(@D)/flow.log 2>&1; then touch $@; else tail -n 5 $(@D)/flow.log; fi
