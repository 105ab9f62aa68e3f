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

.PHONY: lint elab unit test random coverage mutants synth clean $(LINT_TARGETS) $(ELAB_TARGETS)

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

# UNIT TESTBENCHES
UNIT_DIR := $(abspath $(WORK_DIR))/unit
unit:
	mkdir -p $(UNIT_DIR)
	cd $(UNIT_DIR) && $(SIM) $(SIM_FLAGS) -F $(CURDIR)/rtl/sim.f +incdir+$(CURDIR)/rtl/pkg \
	  $(CURDIR)/rtl/common/sy_ram_sp.sv $(CURDIR)/dv/unit/ram/ram_check.sv $(CURDIR)/dv/unit/ram/tb_ram.sv \
	  $(SIM_TOP) tb_ram $(SIM_SEED) 1
	cd $(UNIT_DIR) && $(SIM) $(SIM_FLAGS) +incdir+$(CURDIR)/rtl/pkg $(CURDIR)/rtl/pkg/sy_pkg.sv \
	  $(CURDIR)/rtl/decode/sy_decode.sv $(CURDIR)/rtl/decode/sy_dispatch.sv $(CURDIR)/dv/unit/decode/tb_decode.sv \
	  $(SIM_TOP) tb_decode $(SIM_SEED) 1
	cd $(UNIT_DIR) && $(SIM) $(SIM_FLAGS) -F $(CURDIR)/dv/unit/vq/vq.f $(SIM_TOP) tb_vq $(SIM_SEED) 1
	cd $(UNIT_DIR) && $(SIM) $(SIM_FLAGS) -F $(CURDIR)/dv/unit/dtcm/files.f $(CURDIR)/dv/unit/dtcm/tb_dtcm.sv \
	  $(SIM_TOP) tb $(SIM_SEED) 1
	cd $(UNIT_DIR) && $(SIM) $(SIM_FLAGS) -F $(CURDIR)/dv/unit/dtcm/files.f $(CURDIR)/dv/unit/dtcm/tb_dtcm.sv \
	  -GVLEN=1024 -GDTCM_BYTES=262144 -GDTCM_BANKS=16 -GDTCM_BANK_W=128 -GITCM_BYTES=65536 $(SIM_TOP) tb $(SIM_SEED) 2

# RANDOM PROGRAMS
random:
	$(PYTHON) dv/run_tests.py --rtl-dir $(RTL_DIR) --work-dir $(WORK_DIR)/random --builds "$(BUILD)" --seeds "$(RANDOM_SEEDS)" --tests random_prog

# COVERAGE
# Verilator runs the suite and the random programs with line, branch and user
# coverage, and the report fails below either threshold or on a missed cover point.
COVERAGE_BUILDS ?= small large
COVERAGE_JOBS ?= 4
COVERAGE_LINE_MIN := 90
COVERAGE_BRANCH_MIN := 90
COVERAGE_DIR := $(abspath $(WORK_DIR))/coverage
COVERAGE_RUN := $(PYTHON) dv/run_tests.py --sim verilator --coverage --jobs $(COVERAGE_JOBS) \
  --rtl-dir $(RTL_DIR) --work-dir $(COVERAGE_DIR) --builds "$(COVERAGE_BUILDS)"

# Case folders are cleared and the Verilator builds kept, which Verilator
# reuses while their sources and options are unchanged.
coverage:
	mkdir -p $(COVERAGE_DIR)
	find $(COVERAGE_DIR) -mindepth 2 -maxdepth 2 ! -name verilator-coverage -exec rm -rf {} +
	rm -f $(COVERAGE_DIR)/merged.dat
	status=0; \
	$(COVERAGE_RUN) --seeds "$(SEED)" || status=1; \
	$(COVERAGE_RUN) --seeds "$(RANDOM_SEEDS)" --tests random_prog || status=1; \
	$(PYTHON) dv/coverage/report.py --work-dir $(COVERAGE_DIR) --builds "$(COVERAGE_BUILDS)" \
	  --rtl-dir $(RTL_DIR) --line-min $(COVERAGE_LINE_MIN) --branch-min $(COVERAGE_BRANCH_MIN) || status=1; \
	exit $$status

# MUTANTS
# Each row of the mutant table is applied to a copy of the committed RTL and
# run against its own test on the small build.
mutants:
	$(PYTHON) dv/mutants/run.py --build small --seed 1 --work-dir $(abspath $(WORK_DIR))/mutants

clean:
	rm -rf $(WORK_DIR)
