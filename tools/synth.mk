FLOW_HOME ?= /opt/orfs/flow

# SYNTHESIS
# Both builds are synthesized whole. The large build also goes unit by unit,
# each unit as top with the large parameters that it declares.
SYNTH_WHOLE_BUILDS := small large
SYNTH_UNIT_BUILD := large
SYNTH_UNITS := sy_fetch sy_dispatch sy_scalar_rf sy_pred_rf sy_salu sy_branch \
               sy_sls sy_vcap sy_ctrl sy_vq sy_vissue sy_valu sy_vperm sy_vmac \
               sy_vlsu sy_dtcm sy_dma_slave sy_vissue_stage sy_vissue_rf

SYNTH_DIR := $(WORK_DIR)/synth
SYNTH_SDC ?= syn/$(TOP).sdc
SYNTH_LIST ?= $(RTL_DIR)/sy_dsp.f
SYNTH_THREADS ?= 4

# Slow corner, RVT cells, with the cells the layout flow bars
SYNTH_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS := $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_, \
                   AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                   OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz \
                   SEQ_RVT_SS_nldm_220123.lib)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# The macro libraries are in ns and go last, because the first library sets the unit.
SYNTH_MACRO_LIBS = $(addprefix $(SYNTH_LIB_DIR)/,$(addsuffix .lib,$(MACROS)))
SYNTH_LIBS = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

SYNTH_RUN_DIRS := $(addsuffix /$(TOP),$(addprefix $(SYNTH_DIR)/,$(SYNTH_WHOLE_BUILDS))) \
                  $(addprefix $(SYNTH_DIR)/$(SYNTH_UNIT_BUILD)/,$(SYNTH_UNITS))
SYNTH_RUNS := $(addsuffix /run.ok,$(SYNTH_RUN_DIRS))
SYNTH_REPORT := $(SYNTH_DIR)/summary.txt
SYNTH_INPUTS := $(wildcard $(RTL_DIR)/*.sv $(RTL_DIR)/*/*.sv) $(SYNTH_LIST) \
                $(RTL_DIR)/builds.mk $(SYNTH_SDC) tools/synth.tcl

.PHONY: $(SYNTH_REPORT)

# A run that fails leaves no run.ok, so the summary lists it and fails, and
# the next call runs it again.
$(SYNTH_DIR)/%/run.ok: $(SYNTH_INPUTS)
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@echo "synthesis: $*"
	@if $(GATESYN) tools/synth.tcl -top $(notdir $*) -out $(@D) -sdc $(SYNTH_SDC) \
	    -list $(SYNTH_LIST) -params "$(patsubst -G%,%,$(PARAMS_$(patsubst %/,%,$(dir $*))))" \
	    -libs "$(SYNTH_LIBS)" -dont_use "$(SYNTH_DONT_USE)" -threads $(SYNTH_THREADS) \
	    $(if $(filter $*,$(SYNTH_STAGED)),-stages $(@D)/stages) \
	    > $(@D)/run.log 2>&1; then touch $@; else grep -m 3 '^ERROR' $(@D)/run.log || true; fi

$(SYNTH_REPORT): $(SYNTH_RUNS)
	$(PYTHON) tools/synth_summary.py --output $@ $(SYNTH_RUN_DIRS)
