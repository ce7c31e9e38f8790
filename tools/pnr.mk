# ==============================================================================
# pnr.mk : layout, equivalence and netlist checks of each unit
# ==============================================================================

PNR_MK_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
include $(PNR_MK_DIR)tools.mk

PYTHON      ?= python3
BUILD       ?= build
PNR_BUILD   ?= $(BUILD)/pnr
PNR_SRC     ?= $(PNR_BUILD)/src
PNR_CORES   ?= 3
# The router's seed of every unit is set in the flow settings; PNR_SEED
# overrides it for one attempt
PNR_SEED    ?=
PNR_CONFIG  ?= syn/config.mk
PNR_SDC     ?= syn/mub_top.sdc

# Settings of one attempt that differ from syn/config.mk, such as
# PNR_FLOW_VARS="CORE_UTILIZATION=30"
PNR_FLOW_VARS ?=

# Smallest first, by the cell counts of make synth-units
PNR_UNITS   ?= fe aoa host rx tx cir fp acq sts rake

ASAP7_DIR   := $(FLOW_HOME)/platforms/asap7
ASAP7_LIBS  := $(addprefix $(ASAP7_DIR)/lib/NLDM/, \
                 asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                 asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                 fakeregfile_128x64.lib)
ASAP7_MACRO_LIB := $(ASAP7_DIR)/lib/NLDM/fakeregfile_128x64.lib
ASAP7_CELL_MODELS := $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
                     $(ASAP7_DIR)/verilog/stdcell/empty.v

PNR_COMMA   := ,
PNR_EQ_LIBS := $(subst ' ','$(PNR_COMMA) ',$(strip $(foreach lib,$(ASAP7_LIBS),'$(lib)')))

FLOW_RESULTS = $(PNR_BUILD)/$(1)/flow/results/asap7/mub_$(1)/base
FLOW_REPORTS = $(PNR_BUILD)/$(1)/flow/reports/asap7/mub_$(1)/base

.PHONY: pnr pnr-src pnr-report pnr-gate pnr-gate-test pnr-gate-xstart pnr-clean \
        $(addprefix pnr-,$(PNR_UNITS)) \
        $(addprefix pnr-flow-,$(PNR_UNITS)) \
        $(addprefix pnr-eq-,$(PNR_UNITS))

.SECONDARY: $(foreach unit,$(PNR_UNITS),$(addprefix $(PNR_BUILD)/$(unit)/,syn.done flow.done eq.done))

# ------------------------------------------------------------------------------
# Committed RTL
# ------------------------------------------------------------------------------
# The layout reads an export of the last commit, so that edits in the work
# tree during a run of several hours do not mix two versions of a unit.
pnr-src: $(PNR_SRC)/COMMIT

$(PNR_SRC)/COMMIT:
	@mkdir -p $(PNR_SRC)
	git archive HEAD rtl dv | tar -x -C $(PNR_SRC)
	git rev-parse HEAD HEAD:rtl > $@

# ------------------------------------------------------------------------------
# Synthesis with stages for the equivalence check
# ------------------------------------------------------------------------------
$(PNR_BUILD)/%/syn.done: $(PNR_SRC)/COMMIT $(PNR_SDC) $(PNR_MK_DIR)synth.tcl
	@mkdir -p $(PNR_BUILD)/$*/syn $(PNR_BUILD)/$*/eq
	@rm -rf $(PNR_BUILD)/$*/eq/stages
	@echo "pnr synth mub_$*"
	@SYNTH_THREADS=$(PNR_CORES) SYNTH_STAGES=$(abspath $(PNR_BUILD)/$*/eq/stages) \
	  $(SYNTH) $(PNR_MK_DIR)synth.tcl mub_$* $(PNR_BUILD)/$*/syn $(PNR_SDC) \
	  $(PNR_SRC)/rtl/common/common.f $(PNR_SRC)/rtl/$*/$*.f \
	  > $(PNR_BUILD)/$*/syn/synth.log 2>&1 || { tail -20 $(PNR_BUILD)/$*/syn/synth.log; exit 1; }
	@touch $@

$(PNR_BUILD)/top/syn/mub_top.v: $(PNR_SRC)/COMMIT $(PNR_SDC) $(PNR_MK_DIR)synth.tcl
	@mkdir -p $(@D)
	@echo "pnr synth mub_top"
	@SYNTH_THREADS=$(PNR_CORES) \
	  $(SYNTH) $(PNR_MK_DIR)synth.tcl mub_top $(@D) $(PNR_SDC) \
	  $(PNR_SRC)/rtl/common/common.f $(PNR_SRC)/rtl/mub_top.f \
	  > $(@D)/synth.log 2>&1 || { tail -20 $(@D)/synth.log; exit 1; }

# ------------------------------------------------------------------------------
# Layout flow
# ------------------------------------------------------------------------------
# $(1) unit
define flow_make
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  DESIGN_NAME=mub_$(1) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_BUILD)/$(1)/syn/mub_$(1).v) \
	  WORK_HOME=$(abspath $(PNR_BUILD)/$(1)/flow) \
	  OPENROAD_EXE=$(ROUTER_EXE) \
	  NUM_CORES=$(PNR_CORES) \
	  $(if $(PNR_SEED),OR_SEED=$(PNR_SEED)) \
	  $(PNR_FLOW_VARS)
endef

# The flow always remakes its synthesis step from SYNTH_NETLIST_FILES, so a
# second call starts again from the floorplan. flow.done holds the exit code
# and the run time in seconds.
.SECONDEXPANSION:
$(PNR_BUILD)/%/flow.done: $(PNR_BUILD)/%/syn.done $(PNR_CONFIG) syn/layout_report.tcl \
                          $$(wildcard $$(dir $(PNR_CONFIG))mub_$$*_macros.tcl)
	@rm -rf $(PNR_BUILD)/$*/flow
	@mkdir -p $(PNR_BUILD)/$*/flow
	@echo "pnr flow mub_$* (log in $(PNR_BUILD)/$*/flow.log)"
	@start=$$(date +%s); \
	cd $(PNR_BUILD)/$*/flow && \
	$(call flow_make,$*) finish > $(abspath $(PNR_BUILD)/$*/flow.log) 2>&1; \
	status=$$?; \
	echo "$$status $$(( $$(date +%s) - start ))" > $(abspath $@); \
	if [ $$status -ne 0 ]; then \
	  tail -20 $(abspath $(PNR_BUILD)/$*/flow.log); \
	fi

$(addprefix pnr-flow-,$(PNR_UNITS)): pnr-flow-%: $(PNR_BUILD)/%/flow.done
	@read status seconds < $<; test $$status -eq 0

# ------------------------------------------------------------------------------
# Equivalence of the routed netlist and the RTL
# ------------------------------------------------------------------------------
# The checker refuses inputs in its own folder, so the reference and the
# netlist lie one folder below it. A result of 2 (no answer) fails. A route
# that ended with violations still leaves its netlist, which is checked too.
$(PNR_BUILD)/%/eq.done: $(PNR_BUILD)/%/flow.done
	@test -f $(call FLOW_RESULTS,$*)/6_final.v || { echo "eq.done: no routed netlist of mub_$*"; exit 1; }
	@rm -rf $(PNR_BUILD)/$*/eq/ref $(PNR_BUILD)/$*/eq/net
	@mkdir -p $(PNR_BUILD)/$*/eq/ref $(PNR_BUILD)/$*/eq/net
	@echo "pnr eqcheck mub_$*"
	@cp $(call FLOW_RESULTS,$*)/6_final.v $(PNR_BUILD)/$*/eq/net/mub_$*.v
	@$(SYNTH) ref --top mub_$* --lib $(ASAP7_MACRO_LIB) \
	  --findings $(PNR_BUILD)/$*/eq/ref/findings.txt \
	  -o $(PNR_BUILD)/$*/eq/ref/ref.v \
	  -F $(PNR_SRC)/rtl/common/common.f -F $(PNR_SRC)/rtl/$*/$*.f \
	  > $(PNR_BUILD)/$*/eq/ref.log 2>&1 || { tail -20 $(PNR_BUILD)/$*/eq/ref.log; exit 1; }
	@{ echo "input_paths:"; \
	   echo "  - ['ref/ref.v', 'ref/ref.v.boxes']"; \
	   echo "  - ['net/mub_$*.v', 'ref/ref.v.boxes']"; \
	   echo "verilog_design1_top: 'mub_$*'"; \
	   echo "verilog_design2_top: 'mub_$*'"; \
	   echo "liberty_files: [$(PNR_EQ_LIBS)]"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['i_clk']"; \
	   echo "hints: ['stages']"; \
	   echo "threads: $(PNR_CORES)"; \
	   echo "budget_wall_s: 3600"; \
	   echo "report_json: 'report.json'"; \
	 } > $(PNR_BUILD)/$*/eq/job.yaml
	@start=$$(date +%s); \
	cd $(PNR_BUILD)/$*/eq && $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; \
	status=$$?; \
	echo "$$status $$(( $$(date +%s) - start ))" > $(abspath $@); \
	tail -3 eqcheck.log

$(addprefix pnr-eq-,$(PNR_UNITS)): pnr-eq-%: $(PNR_BUILD)/%/eq.done
	@read status seconds < $<; test $$status -eq 0

# ------------------------------------------------------------------------------
# One unit, all units
# ------------------------------------------------------------------------------
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(PNR_BUILD)/$*/eq.done; \
	$(PYTHON) $(PNR_MK_DIR)pnr_report.py --build $(PNR_BUILD) $*

# Every unit and check runs even when one fails, and the target fails at the end
pnr: $(PNR_SRC)/COMMIT
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(PNR_BUILD)/$$unit/eq.done; \
	done; \
	$(MAKE) --no-print-directory -k -f $(firstword $(MAKEFILE_LIST)) pnr-gate; \
	$(PYTHON) $(PNR_MK_DIR)pnr_report.py --build $(PNR_BUILD) --gate --drc $(PNR_UNITS)

pnr-report:
	@$(PYTHON) $(PNR_MK_DIR)pnr_report.py --build $(PNR_BUILD) --gate --drc $(PNR_UNITS)

# ------------------------------------------------------------------------------
# Synthesized top in the simulator
# ------------------------------------------------------------------------------
# The testbench comes from the export and the gate harness from the work
# tree, which is copied beside it. $(1) run folder, $(2) file list, $(3) top
# and arguments
define gate_sim
	@rm -rf $(1) && mkdir -p $(1) $(PNR_SRC)/dv/gate
	@cp dv/gate/*.f dv/gate/*.sv $(PNR_SRC)/dv/gate/
	@start=$$(date +%s); \
	cd $(1) && $(SIM) $(SIM_FLAGS) -nospecify \
	  $(addprefix -v ,$(ASAP7_CELL_MODELS)) \
	  $(abspath $(PNR_SRC)/rtl/common/mub_pkg.sv) \
	  -F $(abspath $(PNR_SRC)/rtl/macros/macros.f) \
	  $(abspath $(PNR_BUILD)/top/syn/mub_top.v) \
	  -F $(abspath $(PNR_SRC)/$(2)) $(SIM_TOP_OPT) $(3) > sim.log 2>&1; \
	status=$$?; \
	echo "$$status $$(( $$(date +%s) - start ))" > sim.done; \
	tail -3 sim.log; \
	test $$status -eq 0 && grep -q "TEST PASSED" sim.log
endef

pnr-gate: pnr-gate-test pnr-gate-xstart

# The testbench's own list without its RTL lists, written beside it so that
# its relative paths hold
pnr-gate-test: $(PNR_BUILD)/top/syn/mub_top.v
	@echo "pnr gate test top_regs"
	@grep -v '^-F' $(PNR_SRC)/dv/tb/tb.f > $(PNR_SRC)/dv/tb/tb_gate.f
	$(call gate_sim,$(PNR_BUILD)/gate_test,dv/tb/tb_gate.f,tb_top $(SIM_SEED_OPT) 1 +test=regs +cover=apb_error_response)

pnr-gate-xstart: $(PNR_BUILD)/top/syn/mub_top.v
	@echo "pnr gate reset from X"
	$(call gate_sim,$(PNR_BUILD)/gate_xstart,dv/gate/gate_xstart.f,tb_gate_xstart $(SIM_SEED_OPT) 1)

pnr-clean:
	rm -rf $(PNR_BUILD)
