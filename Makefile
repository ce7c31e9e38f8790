# ==============================================================================
# Makefile : lint, test, elaboration and implementation targets
# ==============================================================================

include tools/tools.mk

PYTHON      ?= python3
BUILD       ?= build
JOBS        ?= $(shell nproc)

# ------------------------------------------------------------------------------
# Builds: top module and file list, each linted and elaborated whole
# ------------------------------------------------------------------------------
BUILDS      ?= mub_top:rtl/mub_top.f mub_aoa:rtl/aoa/aoa.f
COMMON_F    := rtl/common/common.f
MACROS_F    := rtl/macros/macros.f
WAIVERS     := rtl/lint_waivers.vlt

export SIM SIM_FLAGS SIM_TOP_OPT SIM_SEED_OPT SIM_RANDINIT SIM_ERROR_LINE

# Synthesis, measured targets, coverage and formal proofs
include tools/synth.mk
include tools/pnr.mk
include dv/targets.mk
include dv/ctrl.mk
include dv/coverage.mk
include dv/formal.mk

.PHONY: all ci lint lint-verilator lint-slang test test-model test-sim elab sim \
        mutants mutants-draw clean durations

all: lint test elab

# ------------------------------------------------------------------------------
# CI: every step at once in one pool of JOBS slots
# ------------------------------------------------------------------------------
# The runners draw their slots from make's jobserver, so the steps share the
# cores and none idles at a step's tail. Each step's output is kept in its log
# and printed in step order at the end.
CI_STEPS    := lint elab test-model test-sim mutants formal coverage
CI_LOGS     := $(BUILD)/ci-steps
PRE_CACHE   := $(BUILD)/pre-steps

ci:
	@rm -rf $(CI_LOGS)
	+@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix ci-step-,$(CI_STEPS))
	@$(PYTHON) dv/scripts/ci_steps.py summary --dir $(CI_LOGS) $(CI_STEPS)

ci-step-%:
	+@$(PYTHON) dv/scripts/ci_steps.py step --dir $(CI_LOGS) $* -- \
	  $(MAKE) --no-print-directory -Otarget $*

# Refresh the recorded run times from the last test, coverage and mutant runs
durations:
	$(PYTHON) dv/scripts/ci_steps.py durations $(BUILD)/tests/durations.tsv \
	  $(COV_BUILD)/durations.tsv $(BUILD)/mutants/durations.tsv

$(BUILD):
	mkdir -p $@

# ------------------------------------------------------------------------------
# Lint
# ------------------------------------------------------------------------------
lint: lint-verilator lint-slang

lint-verilator: | $(BUILD)
	@set -e; for b in $(BUILDS); do \
	  top=$${b%%:*}; flist=$${b#*:}; \
	  echo "lint (verilator) $$top"; \
	  verilator --lint-only -Wall $(WAIVERS) -F $(COMMON_F) -F $(MACROS_F) -F $$flist \
	    --top-module $$top > $(BUILD)/lint-$$top.log 2>&1 || { cat $(BUILD)/lint-$$top.log; exit 1; }; \
	  if grep -q '^%' $(BUILD)/lint-$$top.log; then cat $(BUILD)/lint-$$top.log; exit 1; fi; \
	done

lint-slang:
	@set -e; for b in $(BUILDS); do \
	  top=$${b%%:*}; flist=$${b#*:}; \
	  echo "lint (slang) $$top"; \
	  slang -q -F $(COMMON_F) -F $(MACROS_F) -F $$flist --top $$top; \
	done

# ------------------------------------------------------------------------------
# Tests
# ------------------------------------------------------------------------------
test: test-model test-sim

test-model:
	$(PYTHON) -m pytest -q dv/model dv/unit

test-sim:
	$(PYTHON) dv/scripts/run_tests.py -j $(JOBS) --build $(BUILD)/tests --pre-cache $(PRE_CACHE) $(TESTS)

# One simulation by hand: make sim FLIST=... TB=... SEED=1 ARGS=+...
sim: | $(BUILD)
	mkdir -p $(BUILD)/sim && cd $(BUILD)/sim && \
	  $(SIM) $(SIM_FLAGS) -F $(CURDIR)/$(FLIST) $(SIM_TOP_OPT) $(TB) \
	  $(SIM_SEED_OPT) $(or $(SEED),1) $(ARGS)

# ------------------------------------------------------------------------------
# Elaboration check
# ------------------------------------------------------------------------------
elab:
	@set -e; for b in $(BUILDS); do \
	  top=$${b%%:*}; flist=$${b#*:}; \
	  echo "elab $$top"; \
	  $(ELAB) $(ELAB_TOP_OPT) $$top $(ELAB_FLAGS) \
	    $(addprefix $(ELAB_OWN_OPT) ,$(shell sed 's|^|rtl/macros/|' $(MACROS_F))) \
	    $(addprefix $(ELAB_BOX_OPT) ,$(basename $(shell cat $(MACROS_F)))) \
	    -F $(COMMON_F) -F $$flist; \
	done

# ------------------------------------------------------------------------------
# Mutants
# ------------------------------------------------------------------------------
mutants:
	$(PYTHON) dv/scripts/mutants.py run --build $(BUILD)/mutants -j $(JOBS) --pre-cache $(PRE_CACHE) \
	  $(if $(IDS),--ids $(IDS))

clean:
	rm -rf $(BUILD)
