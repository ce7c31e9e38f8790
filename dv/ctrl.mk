# ==============================================================================
# ctrl.mk : reconfiguration target over ranging rounds
# ==============================================================================

# 12 runs of 28 rounds give 1,008 frames, each after a random commit
RECONFIG_RUNS    ?= 12
RECONFIG_ROUNDS  ?= 28
RECONFIG_JOBS    ?= $(JOBS)
RECONFIG_BUILD   := $(BUILD)/reconfig
RECONFIG_LIST    := $(RECONFIG_BUILD)/reconfig.yaml
RECONFIG_SEEDS    = $(shell seq -s ', ' 1 $(RECONFIG_RUNS))
RECONFIG_FRAMES   = $(shell echo $$(( $(RECONFIG_RUNS) * $(RECONFIG_ROUNDS) * 3 )))

.PHONY: target-reconfig

# The test list is written here rather than in dv/tests, so that the full
# target stays out of the per-landing test run.
target-reconfig:
	@test $(RECONFIG_FRAMES) -ge 1000 || { echo "target-reconfig: $(RECONFIG_FRAMES) frames, under 1,000"; exit 1; }
	mkdir -p $(RECONFIG_BUILD)
	printf '%s\n' \
	  '- name: ctrl_reconfig_target' \
	  '  filelist: dv/tb/tb_ctrl.f' \
	  '  top: tb_ctrl' \
	  '  seeds: [$(RECONFIG_SEEDS)]' \
	  '  plusargs:' \
	  '    - +test=reconfig' \
	  '    - +rounds=$(RECONFIG_ROUNDS)' \
	  '    - "+ppm_a=10"' \
	  '    - "+ppm_b=-10"' \
	  '    - "+error_limit=1000000"' \
	  '    - "+max_cycles=$(shell echo $$(( $(RECONFIG_ROUNDS) * 3 * 60000 + 100000 )))"' \
	  '  timeout: 86400' > $(RECONFIG_LIST)
	@echo "target-reconfig: $(RECONFIG_RUNS) runs of $(RECONFIG_ROUNDS) rounds, $(RECONFIG_FRAMES) frames"
	@start=$$(date +%s); \
	$(PYTHON) dv/scripts/run_tests.py -j $(RECONFIG_JOBS) --lists $(RECONFIG_LIST) \
	  --build $(RECONFIG_BUILD) --timeout 86400; status=$$?; \
	echo "target-reconfig: wall time $$(( $$(date +%s) - start )) s"; \
	grep -h "reconfig summary" $(RECONFIG_BUILD)/ctrl_reconfig_target_s*/run.log; \
	exit $$status
