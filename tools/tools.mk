GATESYN ?= gatesyn
POPPY ?= poppy

# SIMULATOR
# dv/run_tests.py appends the file lists, -G overrides, testbench, --top and --seed.
SIM := $(POPPY) sim

# The runner keeps every core busy with tests side by side, so each run gets
# one thread.
SIM_THREADS ?= 1

# The tests of one build share a compiled image, which Poppy keeps in its
# cache and checks against the sources on every run. Copies of the RTL (the
# mutant rows) are compiled once each and keep no cache.
SIM_CACHE ?= $(if $(filter rtl,$(RTL_DIR)),$(abspath $(WORK_DIR))/sim-cache)
SIM_FLAGS := --timescale 1ns/1ps --threads $(SIM_THREADS) $(if $(SIM_CACHE),--cache $(SIM_CACHE))

# Top module and seed of a simulator run, for the unit testbenches
SIM_TOP := --top
SIM_SEED := --seed
# Start every variable of the core from a random two-state value. The runner
# puts the run's seed in place of {seed}.
SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module $(TOP)

# ELABORATION BY SYNTHESIS
# The macro models are read as trusted sources and kept as black boxes, so only
# their pins take part in the driver and loop checks.
ELAB_CMD = $(GATESYN) lint --top $(TOP) --rules chip --no-latches \
           $(addprefix --ours ,$(MACRO_MODELS)) $(addprefix --blackbox ,$(MACROS))

include tools/synth.mk
include tools/pnr.mk
include tools/equiv.mk
