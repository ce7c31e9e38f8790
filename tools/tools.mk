# ==============================================================================
# tools.mk : commands of the simulator, synthesis and equivalence tools
# ==============================================================================

# Simulator: compile and run in one step, exit 1 on an error or failed assertion.
# One thread a run: the runs go side by side, and the simulator's default of
# one thread a core took about a third more processor time for the same runs.
SIM            ?= poppy sim
SIM_SEED_OPT   ?= --seed
SIM_TOP_OPT    ?= --top
SIM_FLAGS      ?= --timescale 1ns/1ps --threads 1 --build-threads 1
SIM_RANDINIT   ?= --two-state=random:{seed} --two-state-module

# First line of the simulator's report of an error, fatal or failed assertion.
# The test runner compares these reports with a known issue's expected failure.
SIM_ERROR_LINE ?= ^(ERROR|FATAL):

# Elaboration check: latches, loops, undriven and multiply driven nets
ELAB           ?= gatesyn lint
ELAB_FLAGS     ?= --rules chip --no-latches
ELAB_TOP_OPT   ?= --top
ELAB_OWN_OPT   ?= --ours
ELAB_BOX_OPT   ?= --blackbox

# Synthesis and equivalence
SYNTH          ?= gatesyn
EQCHECK        ?= eqcheck
ROUTER_EXE     ?= $(shell which laypnr)
