RTL_DIR ?= rtl
BUILD ?= small large mid
SEED ?= 1
RANDOM_SEEDS ?= 1 2 3 4 5 6 7 8
TESTS ?=
WORK_DIR ?= build
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang

TOP := sy_dsp

include rtl/builds.mk
include tools/tools.mk

RTL_LIST := -F $(RTL_DIR)/sy_dsp.f
MODEL_LIST := -F $(RTL_DIR)/sim.f
MACRO_MODELS := $(addprefix $(RTL_DIR)/,$(filter %.sv,$(file < $(RTL_DIR)/sim.f)))
MACROS := $(filter-out sy_%,$(basename $(notdir $(MACRO_MODELS))))

export SIM SIM_FLAGS SIM_RANDOM_INIT $(addprefix PARAMS_,$(BUILDS))

LINT_TARGETS := $(addprefix lint-,$(BUILDS))
ELAB_TARGETS := $(addprefix elab-,$(BUILDS))

.PHONY: lint elab test random mutants synth clean $(LINT_TARGETS) $(ELAB_TARGETS)

# LINT
lint: $(addprefix lint-,$(BUILD))

$(LINT_TARGETS): lint-%:
	$(VERILATOR) --lint-only -Wall --quiet --top-module $(TOP) $(PARAMS_$*) \
	  $(RTL_DIR)/lint/verilator.vlt $(RTL_LIST) $(MODEL_LIST)
	$(SLANG) --quiet --error-limit 0 -Werror --top $(TOP) $(PARAMS_$*) $(RTL_LIST) $(MODEL_LIST)

# ELABORATION BY SYNTHESIS
elab: $(addprefix elab-,$(BUILD))

$(ELAB_TARGETS): elab-%:
	$(ELAB_CMD) $(PARAMS_$*) $(RTL_LIST)

# SYNTHESIS
synth: $(SYNTH_REPORT)

# TESTS
test:
	$(PYTHON) dv/run_tests.py --rtl-dir $(RTL_DIR) --work-dir $(WORK_DIR)/test --builds "$(BUILD)" --seeds "$(SEED)" $(if $(TESTS),--tests "$(TESTS)")

# RANDOM PROGRAMS
random:
	$(PYTHON) dv/run_tests.py --rtl-dir $(RTL_DIR) --work-dir $(WORK_DIR)/random --builds "$(BUILD)" --seeds "$(RANDOM_SEEDS)" --tests random_prog

# MUTANTS
# Each row of the mutant table is applied to a copy of the committed RTL and
# run against its own test on the small build.
mutants:
	$(PYTHON) dv/mutants/run.py --build small --seed 1 --work-dir $(abspath $(WORK_DIR))/mutants

clean:
	rm -rf $(WORK_DIR)
