# ==============================================================================
# coverage.mk : line, branch and cover-point coverage target
# ==============================================================================

COV_BUILD     ?= $(BUILD)/coverage
COV_JOBS      ?= 3
COV_SEEDS     ?= first
COV_LISTS     ?= unit_acq unit_aoa unit_cir unit_fe unit_fp unit_host unit_rake unit_rx unit_sts unit_tx top integ

.PHONY: coverage coverage-report

# Build every bench with coverage, run its tests, merge and judge
coverage:
	$(PYTHON) dv/coverage/run_coverage.py --build $(COV_BUILD) -j $(COV_JOBS) \
	  --seeds $(COV_SEEDS) --lists $(COV_LISTS) --pre-cache $(PRE_CACHE)

# Judge the data of the last run again, after an exclusion changes
coverage-report:
	$(PYTHON) dv/coverage/run_coverage.py --build $(COV_BUILD) --seeds $(COV_SEEDS) \
	  --lists $(COV_LISTS) --report-only
