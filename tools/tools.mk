# ==============================================================================
# tools.mk : commands of the simulator, synthesis and equivalence tools
# ==============================================================================

# Simulator: compile and run in one step, exit 1 on an error or failed assertion
SIM            ?= poppy sim
SIM_SEED_OPT   ?= --seed
SIM_TOP_OPT    ?= --top
SIM_FLAGS      ?= --timescale 1ns/1ps
SIM_RANDINIT   ?= --two-state=random:{seed} --two-state-module

# Elaboration check: latches, loops, undriven and multiply driven nets
ELAB           ?= gatesyn lint
ELAB_FLAGS     ?= --rules chip --no-latches

# Synthesis and equivalence
SYNTH          ?= gatesyn
EQCHECK        ?= eqcheck
ROUTER_EXE     ?= $(shell which laypnr)
