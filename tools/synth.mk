# ==============================================================================
# synth.mk : synthesis and slow-corner timing targets
# ==============================================================================

SYNTH_MK_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
include $(SYNTH_MK_DIR)tools.mk

PYTHON        ?= python3
BUILD         ?= build
SYN_BUILD     ?= $(BUILD)/syn
SYN_SDC       ?= syn/mub_top.sdc
SYNTH_THREADS ?= $(shell nproc)
TIMER_EXE     ?= $(ROUTER_EXE)

SYN_COMMON_F  := rtl/common/common.f
SYN_UNITS     := host tx fe acq cir fp rake rx sts aoa

export SYNTH_THREADS

.PHONY: synth synth-units $(addprefix synth-,$(SYN_UNITS))

# ------------------------------------------------------------------------------
# One top: netlist, reports, timer and summary
# ------------------------------------------------------------------------------
# $(1) top, $(2) output folder, $(3) file list
define syn_run
	@mkdir -p $(2)
	@echo "synth $(1) -> $(2)"
	@$(SYNTH) $(SYNTH_MK_DIR)synth.tcl $(1) $(2) $(SYN_SDC) $(SYN_COMMON_F) $(3) \
	  > $(2)/$(1).log 2>&1 || { tail -20 $(2)/$(1).log; exit 1; }
	@TIMING_TOP=$(1) TIMING_NETLIST=$(2)/$(1).v TIMING_SDC=$(SYN_SDC) TIMING_OUT=$(2)/$(1) \
	  $(TIMER_EXE) -no_splash -exit $(SYNTH_MK_DIR)synth_timing.tcl \
	  > $(2)/$(1).sta.log 2>&1 || { tail -20 $(2)/$(1).sta.log; exit 1; }
	@$(PYTHON) $(SYNTH_MK_DIR)synth_report.py $(1) $(2)
endef

synth:
	$(call syn_run,mub_top,$(SYN_BUILD),rtl/mub_top.f)

$(addprefix synth-,$(SYN_UNITS)): synth-%:
	$(call syn_run,mub_$*,$(SYN_BUILD)/units/$*,rtl/$*/$*.f)

# Every unit runs even when one fails, and the target fails at the end
synth-units:
	@failed=""; for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-$$unit || failed="$$failed $$unit"; \
	done; \
	$(PYTHON) $(SYNTH_MK_DIR)synth_report.py --table $(SYN_BUILD)/units $(SYN_UNITS); \
	if [ -n "$$failed" ]; then echo "synth-units: failed:$$failed"; exit 1; fi
