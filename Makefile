RTL_DIR ?= rtl
BUILD ?= small large mid
SEED ?= 1
RANDOM_SEEDS ?= 1 2 3 4 5 6 7 8
TESTS ?=
JOBS ?= $(shell nproc)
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

.PHONY: lint elab unit test random coverage mutants synth pnr equiv gates clean $(LINT_TARGETS) $(ELAB_TARGETS)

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

# LAYOUT
# The small build is laid out whole and the large build unit by unit. A large
# unit past 40,000 cells is laid out by its submodules (fetch, vector issue),
# with narrower vectors or with fewer slots, as the build names below say. The
# fetch buffer and line select are laid out in the whole fetch at four slots,
# and the vector load-store unit with 128-bit vectors over 32-bit banks.
# The vector issue stage is laid out at full size and the vector register file
# with 256-bit vectors.
PARAMS_large-v256 := $(patsubst -GVLEN=%,-GVLEN=256,$(PARAMS_large))
PARAMS_large-v128 := $(patsubst -GVLEN=%,-GVLEN=128,$(PARAMS_large))
PARAMS_large-i4 := $(patsubst -GISSUE_W=%,-GISSUE_W=4,$(PARAMS_large))
PARAMS_large-v128-w32 := $(patsubst -GDTCM_BANK_W=%,-GDTCM_BANK_W=32,$(PARAMS_large-v128))
PNR_BLOCKS := small/sy_dsp \
              $(addprefix large/,sy_dispatch sy_scalar_rf sy_pred_rf sy_salu sy_branch sy_sls \
                sy_vcap sy_ctrl sy_vq sy_dtcm sy_dma_slave sy_fetch_itcm sy_fetch_align) \
              $(addprefix large-i4/,sy_fetch_pa sy_fetch) $(addprefix large-v256/,sy_valu sy_vperm) \
              large/sy_vissue_stage large-v256/sy_vissue_rf large-v128/sy_vmac large-v128-w32/sy_vlsu
PNR_REPORT := $(PNR_DIR)/summary.txt
SYNTH_STAGED ?= $(PNR_BLOCKS)

pnr: $(PNR_REPORT)

.PHONY: $(PNR_REPORT)
$(PNR_REPORT): $(addprefix $(PNR_DIR)/,$(addsuffix /flow.ok,$(PNR_BLOCKS)))
	$(PYTHON) syn/pnr_summary.py --root $(PNR_DIR) --output $@ $(addprefix $(PNR_DIR)/,$(PNR_BLOCKS))

# EQUIVALENCE
equiv: $(addprefix $(EQUIV_DIR)/,$(addsuffix /equiv.ok,$(PNR_BLOCKS)))

# NETLIST CHECKS
# The synthesized small build runs the fir test beside an RTL copy, which
# gives the commit monitor its trace, and leaves reset from an unknown state
# with every control output known.
GATES_DIR := $(abspath $(WORK_DIR))/gates
GATES_NETLIST := $(SYNTH_DIR)/small/$(TOP)/$(TOP).v
CELL_MODEL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS = $(wildcard $(CELL_MODEL_DIR)/*RVT*.v) $(CELL_MODEL_DIR)/empty.v

gates: $(SYNTH_DIR)/small/$(TOP)/run.ok
	$(PYTHON) dv/gates/make_twin.py --rtl-dir $(RTL_DIR) --netlist $(GATES_NETLIST) \
	  --cell-models $(CELL_MODELS) --out $(GATES_DIR)/rtl
	$(PYTHON) dv/run_tests.py --rtl-dir $(GATES_DIR)/rtl --work-dir $(GATES_DIR)/test \
	  --builds small --seeds 1 --tests fir --jobs 1
	cd $(GATES_DIR) && $(SIM) $(SIM_FLAGS) +incdir+$(CURDIR)/rtl/pkg $(CURDIR)/rtl/pkg/sy_pkg.sv \
	  $(CURDIR)/rtl/pkg/sy_axi_pkg.sv -F $(CURDIR)/$(RTL_DIR)/sim.f $(CELL_MODELS) \
	  $(abspath $(GATES_NETLIST)) $(CURDIR)/dv/gates/tb_reset_x.sv $(SIM_TOP) tb_reset_x $(SIM_SEED) 1 \
	  > $(GATES_DIR)/reset_x.log 2>&1 || (tail -n 5 $(GATES_DIR)/reset_x.log; exit 1)
	grep -q 'tb: PASSED' $(GATES_DIR)/reset_x.log

# TESTS
# The whole suite runs every test with the seed and the random programs with
# the random seeds, in one pool. The mid-span build runs the set below, which
# covers each parameter in which it differs from the shipped builds. Tests
# named in TESTS run on every build with the seed.
TESTS_mid := backedge_timing br_pc_wrap branch branch_delay_lines collision dma_check dma_traffic \
             dotnew fir fir_dma illegal interrupts irq_latency irq_priority kern_autocorr kern_dot \
             kern_iir kern_lms kern_maxidx kern_vq line_span_redirect loop_overflow loop_return_edges \
             loops random_prog salu scalar_mem sync_full_dma valu valu_types vext_sync vls \
             vls_dma_partial vls_strides vmac vperm
SUITE_ARGS = --random-seeds "$(RANDOM_SEEDS)" \
             $(foreach build,$(BUILD),$(if $(TESTS_$(build)),--build-tests $(build) "$(TESTS_$(build))"))

test:
	$(PYTHON) dv/run_tests.py --rtl-dir $(RTL_DIR) --work-dir $(WORK_DIR)/test --builds "$(BUILD)" --seeds "$(SEED)" \
	  --jobs $(JOBS) $(if $(TESTS),--tests "$(TESTS)",$(SUITE_ARGS))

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
	$(PYTHON) dv/unit/valu/vectors.py --vlen 128 --seed $(SEED) --output $(UNIT_DIR)/valu_128.txt
	cd $(UNIT_DIR) && $(SIM) $(SIM_FLAGS) -F $(CURDIR)/dv/unit/valu/valu.f $(SIM_TOP) tb_valu $(SIM_SEED) 1 \
	  +vectors=valu_128.txt
	$(PYTHON) dv/unit/valu/vectors.py --vlen 1024 --rounds 40 --seed $(SEED) --output $(UNIT_DIR)/valu_1024.txt
	cd $(UNIT_DIR) && $(SIM) $(SIM_FLAGS) -F $(CURDIR)/dv/unit/valu/valu.f -GVLEN=1024 $(SIM_TOP) tb_valu \
	  $(SIM_SEED) 1 +vectors=valu_1024.txt

# RANDOM PROGRAMS
random:
	$(PYTHON) dv/run_tests.py --rtl-dir $(RTL_DIR) --work-dir $(WORK_DIR)/random --builds "$(BUILD)" --seeds "$(RANDOM_SEEDS)" --jobs $(JOBS) --tests random_prog

# FORMAL
# Every task of every proof in dv/formal, four at a time. A failed, undecided
# or timed-out task fails the target.
FORMAL_JOBS ?= 4
.PHONY: formal
formal:
	$(PYTHON) dv/formal/run.py --work-dir $(abspath $(WORK_DIR))/formal --jobs $(FORMAL_JOBS)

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
# reuses while their sources and options are unchanged. The random programs
# take the random seeds and every other test the seed, in one run that
# builds each testbench once.
coverage:
	mkdir -p $(COVERAGE_DIR)
	find $(COVERAGE_DIR) -mindepth 2 -maxdepth 2 ! -name verilator-coverage -exec rm -rf {} +
	rm -f $(COVERAGE_DIR)/merged.dat
	status=0; \
	$(COVERAGE_RUN) --seeds "$(SEED)" --random-seeds "$(RANDOM_SEEDS)" || status=1; \
	$(PYTHON) dv/coverage/report.py --work-dir $(COVERAGE_DIR) --builds "$(COVERAGE_BUILDS)" \
	  --rtl-dir $(RTL_DIR) --line-min $(COVERAGE_LINE_MIN) --branch-min $(COVERAGE_BRANCH_MIN) || status=1; \
	exit $$status

# MUTANTS
# Each row of the mutant table is applied to a copy of the committed RTL and
# run against its own test on the small build.
mutants:
	$(PYTHON) dv/mutants/run.py --build small --seed 1 --jobs $(if $(filter command line,$(origin JOBS)),$(JOBS),4) --work-dir $(abspath $(WORK_DIR))/mutants

clean:
	rm -rf $(WORK_DIR)
