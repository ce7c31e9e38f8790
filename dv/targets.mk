# ==============================================================================
# targets.mk : timestamp and BER target measurements
# ==============================================================================

TARGET_BUILD     ?= $(BUILD)/targets
TARGET_JOBS      ?= $(JOBS)
TARGET_TIMEOUT   ?= 3600

# Timestamp, single path: 300 frames as 30 runs of 10
TS_RUNS          ?= 30
TS_FRAMES        ?= 10

# Timestamp, first path 6 dB below and 10 ns ahead of the strongest
TS_MP_RUNS       ?= 30
TS_MP_FRAMES     ?= 10

# Timestamp against fixed clock offsets of A and B (ppm): 100 frames per pair,
# as 10 runs of 10 on the same seeds
TS_OFF_RUNS      ?= 10
TS_OFF_FRAMES    ?= 10
TS_OFFSETS       ?= -20:+20,0:0,+20:-20

# BER: points around both receivers' crossings, RUNS x FRAMES each, at most
# three simulations at a time
BER_POINTS       ?= qpsk:6.5,7,7.5,8,8.5,9;16qam:10.5,11,11.5,12,12.5,13
BER_RUNS         ?= 6
BER_FRAMES       ?= 8
BER_LEN          ?= 1500
BER_JOBS         ?= 3

# BER with A and B 20 ppm apart, both ways for QPSK
BER_OFF_QPSK     ?= 7.5,8,8.5,9
BER_OFF_16QAM    ?= 11.5,12,12.5,13,13.5
BER_OFF_RUNS     ?= 4
BER_OFF_FRAMES   ?= 8

# Rate code 5 on an ideal channel, one payload per frame
RATE5_RUNS       ?= 45
RATE5_FRAMES     ?= 30
RATE5_FE_SEEDS   ?= 10001,10004,10005,10011,10012,10014,10015,10024,10029,10031,10045

# STS check: honest frames and the early-copy attack, RUNS x FRAMES per point
STS_RUNS         ?= 10
STS_FRAMES       ?= 10

# Angle of arrival: RUNS x FRAMES per point after a calibration run of
# 2^AOA_LOG2N frames, at most three simulations at a time
AOA_RUNS         ?= 4
AOA_FRAMES       ?= 25
AOA_LOG2N        ?= 3
AOA_JOBS         ?= 3

RUN_TESTS        := $(PYTHON) dv/scripts/run_tests.py -j $(TARGET_JOBS) --timeout $(TARGET_TIMEOUT)

.PHONY: targets target-ts target-ts-multipath target-ts-offset target-ber target-ber-offset \
        target-rate5 target-rate5-fe target-rate5-model target-sts target-aoa

targets: target-ts target-ts-multipath target-ts-offset target-ber target-ber-offset target-rate5 \
         target-rate5-model target-sts target-aoa

# ------------------------------------------------------------------------------
# Timestamp error
# ------------------------------------------------------------------------------
# The half-sample score takes the centre of the held DAC sample as the
# reference. It is printed for comparison and decides nothing.
define score_timestamps
	cat $(1)/$(2)_s*/ts.csv > $(1)/ts.csv 2>/dev/null || true
	cat $(1)/$(2)_s*/ts_centre.csv > $(1)/ts_centre.csv 2>/dev/null || true
	@echo "half-sample reference, for comparison only:"
	-@$(PYTHON) dv/scripts/ts_score.py --check $(3) $(1)/ts_centre.csv | grep -v '^PASS\|^FAIL'
	@echo "target:"
	$(PYTHON) dv/scripts/ts_score.py --check $(3) --frames $(4) $(1)/ts.csv
endef

target-ts:
	rm -rf $(TARGET_BUILD)/ts
	$(PYTHON) dv/scripts/target_runs.py timestamp --name target_ts --runs $(TS_RUNS) \
	  --frames $(TS_FRAMES) --first-seed 1001 --profile single --snr-db -15 \
	  --out $(TARGET_BUILD)/ts/runs.yaml
	$(RUN_TESTS) --lists $(TARGET_BUILD)/ts/runs.yaml --build $(TARGET_BUILD)/ts; \
	  echo $$? > $(TARGET_BUILD)/ts/runs.status
	$(call score_timestamps,$(TARGET_BUILD)/ts,target_ts,rms,$(shell echo $$(($(TS_RUNS) * $(TS_FRAMES)))))
	@test "$$(cat $(TARGET_BUILD)/ts/runs.status)" = 0 || { echo "FAIL: a run failed"; exit 1; }

target-ts-multipath:
	rm -rf $(TARGET_BUILD)/ts_multipath
	$(PYTHON) dv/scripts/target_runs.py timestamp --name target_ts_multipath --runs $(TS_MP_RUNS) \
	  --frames $(TS_MP_FRAMES) --first-seed 2001 --profile first_path --snr-db -15 \
	  --out $(TARGET_BUILD)/ts_multipath/runs.yaml
	$(RUN_TESTS) --lists $(TARGET_BUILD)/ts_multipath/runs.yaml --build $(TARGET_BUILD)/ts_multipath; \
	  echo $$? > $(TARGET_BUILD)/ts_multipath/runs.status
	$(call score_timestamps,$(TARGET_BUILD)/ts_multipath,target_ts_multipath,p95,$(shell echo $$(($(TS_MP_RUNS) * $(TS_MP_FRAMES)))))
	@test "$$(cat $(TARGET_BUILD)/ts_multipath/runs.status)" = 0 || { echo "FAIL: a run failed"; exit 1; }

# Each offset pair is scored on its own. Entry names carry the pair, with m
# and p for the signs (target_ts_offset_am20_bp20).
target-ts-offset:
	rm -rf $(TARGET_BUILD)/ts_offset
	$(PYTHON) dv/scripts/target_runs.py timestamp --name target_ts_offset --runs $(TS_OFF_RUNS) \
	  --frames $(TS_OFF_FRAMES) --first-seed 4001 --profile single --snr-db -15 \
	  --offsets='$(TS_OFFSETS)' --out $(TARGET_BUILD)/ts_offset/runs.yaml
	$(RUN_TESTS) --lists $(TARGET_BUILD)/ts_offset/runs.yaml --build $(TARGET_BUILD)/ts_offset; \
	  echo $$? > $(TARGET_BUILD)/ts_offset/runs.status
	@status=0; for pair in $$(echo '$(TS_OFFSETS)' | tr ',' ' '); do \
	  tag=$$(echo $$pair | sed 's/-/m/g; s/+/p/g; s/^/a/; s/:/_b/'); \
	  out=$(TARGET_BUILD)/ts_offset/ts_$$tag.csv; \
	  cat $(TARGET_BUILD)/ts_offset/target_ts_offset_$${tag}_s*/ts.csv > $$out 2>/dev/null; \
	  echo "offsets A:B $$pair ppm:"; \
	  $(PYTHON) dv/scripts/ts_score.py --check rms --frames $$(($(TS_OFF_RUNS) * $(TS_OFF_FRAMES))) $$out \
	    || status=1; \
	done; exit $$status
	@test "$$(cat $(TARGET_BUILD)/ts_offset/runs.status)" = 0 || { echo "FAIL: a run failed"; exit 1; }

# ------------------------------------------------------------------------------
# Fixed-point BER against the floating-point receiver
# ------------------------------------------------------------------------------
# Every run records B's ADC samples of each frame in its own folder. The float
# receiver then decodes exactly those samples, and both curves come from the
# same frames.
target-ber:
	rm -rf $(TARGET_BUILD)/ber
	$(PYTHON) dv/scripts/target_runs.py ber --name target_ber --runs $(BER_RUNS) \
	  --frames $(BER_FRAMES) --len $(BER_LEN) --first-seed 3001 --points '$(BER_POINTS)' \
	  --out $(TARGET_BUILD)/ber/runs.yaml
	$(PYTHON) dv/scripts/run_tests.py -j $(BER_JOBS) --timeout $(TARGET_TIMEOUT) \
	  --lists $(TARGET_BUILD)/ber/runs.yaml --build $(TARGET_BUILD)/ber; \
	  echo $$? > $(TARGET_BUILD)/ber/runs.status
	$(PYTHON) dv/scripts/ber_float.py --jobs $(BER_JOBS) \
	  --records $(TARGET_BUILD)/ber/target_ber_*_s*/ > $(TARGET_BUILD)/ber/float.log; \
	  status=$$?; cat $(TARGET_BUILD)/ber/float.log; exit $$status
	$(PYTHON) dv/scripts/ber_compare.py $(TARGET_BUILD)/ber/target_ber_*/float.csv
	@test "$$(cat $(TARGET_BUILD)/ber/runs.status)" = 0 || { echo "FAIL: a run failed"; exit 1; }

# A at +20 ppm and B at -20 ppm for both mappings, and the reverse for QPSK
target-ber-offset:
	rm -rf $(TARGET_BUILD)/ber_offset
	$(PYTHON) dv/scripts/target_runs.py ber --name target_ber_offset --runs $(BER_OFF_RUNS) \
	  --frames $(BER_OFF_FRAMES) --len $(BER_LEN) --first-seed 8001 --offsets=20:-20 \
	  --points 'qpsk:$(BER_OFF_QPSK);16qam:$(BER_OFF_16QAM)' \
	  --out $(TARGET_BUILD)/ber_offset/forward.yaml
	$(PYTHON) dv/scripts/target_runs.py ber --name target_ber_offset --runs $(BER_OFF_RUNS) \
	  --frames $(BER_OFF_FRAMES) --len $(BER_LEN) --first-seed 8501 --offsets=-20:20 \
	  --points 'qpsk:$(BER_OFF_QPSK)' --out $(TARGET_BUILD)/ber_offset/reverse.yaml
	$(PYTHON) dv/scripts/run_tests.py -j $(BER_JOBS) --timeout $(TARGET_TIMEOUT) \
	  --lists $(TARGET_BUILD)/ber_offset/forward.yaml $(TARGET_BUILD)/ber_offset/reverse.yaml \
	  --build $(TARGET_BUILD)/ber_offset; echo $$? > $(TARGET_BUILD)/ber_offset/runs.status
	$(PYTHON) dv/scripts/ber_float.py --jobs $(BER_JOBS) \
	  --records $(TARGET_BUILD)/ber_offset/target_ber_offset_*_s*/ \
	  > $(TARGET_BUILD)/ber_offset/float.log; \
	  status=$$?; cat $(TARGET_BUILD)/ber_offset/float.log; exit $$status
	$(PYTHON) dv/scripts/ber_compare.py --conditions qpsk:20:-20,16qam:20:-20,qpsk:-20:20 \
	  $(TARGET_BUILD)/ber_offset/target_ber_offset_*/float.csv
	@test "$$(cat $(TARGET_BUILD)/ber_offset/runs.status)" = 0 || { echo "FAIL: a run failed"; exit 1; }

# Rate code 5 without noise: both receivers frame by frame on the same records
target-rate5:
	rm -rf $(TARGET_BUILD)/rate5
	$(PYTHON) dv/scripts/target_runs.py ber --name target_rate5 --runs $(RATE5_RUNS) \
	  --frames $(RATE5_FRAMES) --vectors $(RATE5_FRAMES) --len $(BER_LEN) --first-seed 5001 \
	  --channel single --points '64qam:none' --out $(TARGET_BUILD)/rate5/runs.yaml
	$(PYTHON) dv/scripts/run_tests.py -j $(BER_JOBS) --timeout $(TARGET_TIMEOUT) \
	  --lists $(TARGET_BUILD)/rate5/runs.yaml --build $(TARGET_BUILD)/rate5; \
	  echo $$? > $(TARGET_BUILD)/rate5/runs.status
	$(PYTHON) dv/scripts/ber_float.py --jobs $(BER_JOBS) --no-margin \
	  --records $(TARGET_BUILD)/rate5/target_rate5_*_s*/ > $(TARGET_BUILD)/rate5/float.log; \
	  status=$$?; cat $(TARGET_BUILD)/rate5/float.log; exit $$status
	$(PYTHON) dv/scripts/ber_frames.py $(TARGET_BUILD)/rate5/target_rate5_*/float.csv
	@test "$$(cat $(TARGET_BUILD)/rate5/runs.status)" = 0 || { echo "FAIL: a run failed"; exit 1; }

# Rate code 5 again, with B's front-end output recorded and decoded by the float
# receiver as well, on the runs in which target-rate5 found frames that the RTL
# alone failed (on commits 34f9121 and 2f53331)
target-rate5-fe:
	rm -rf $(TARGET_BUILD)/rate5_fe
	$(PYTHON) dv/scripts/target_runs.py ber --name target_rate5_fe --runs $(RATE5_RUNS) \
	  --frames $(RATE5_FRAMES) --vectors $(RATE5_FRAMES) --len $(BER_LEN) --first-seed 5001 \
	  --channel single --points '64qam:none' --seeds $(RATE5_FE_SEEDS) --fe-record \
	  --out $(TARGET_BUILD)/rate5_fe/runs.yaml
	$(PYTHON) dv/scripts/run_tests.py -j $(BER_JOBS) --timeout $(TARGET_TIMEOUT) \
	  --lists $(TARGET_BUILD)/rate5_fe/runs.yaml --build $(TARGET_BUILD)/rate5_fe; \
	  echo $$? > $(TARGET_BUILD)/rate5_fe/runs.status
	$(PYTHON) dv/scripts/ber_fe.py --jobs $(BER_JOBS) $(TARGET_BUILD)/rate5_fe/target_rate5_fe_*_s*/
	@test "$$(cat $(TARGET_BUILD)/rate5_fe/runs.status)" = 0 || { echo "FAIL: a run failed"; exit 1; }

# Rate-5 frame errors of the converters in the model, at several transmit scales
target-rate5-model:
	$(PYTHON) dv/scripts/dac_floor.py --frames 20000 --gains 32,36,40,44,48
	$(PYTHON) dv/scripts/dac_floor.py --chain --frames 300 --gains 40 --amp-db 3,0
	$(PYTHON) dv/scripts/dac_floor.py --chain --frames 300 --gains 36,44 --amp-db 3

# ------------------------------------------------------------------------------
# STS check
# ------------------------------------------------------------------------------
# Measured figures only: the requirements set no target for them.
target-sts:
	rm -rf $(TARGET_BUILD)/sts
	$(PYTHON) dv/scripts/sts_targets.py runs --runs $(STS_RUNS) --frames $(STS_FRAMES) \
	  --first-seed 3001 --out $(TARGET_BUILD)/sts/runs.yaml
	$(RUN_TESTS) --lists $(TARGET_BUILD)/sts/runs.yaml --build $(TARGET_BUILD)/sts; \
	  echo $$? > $(TARGET_BUILD)/sts/runs.status
	$(PYTHON) dv/scripts/sts_targets.py score $(TARGET_BUILD)/sts \
	  --frames $(shell echo $$(($(STS_RUNS) * $(STS_FRAMES))))
	@test "$$(cat $(TARGET_BUILD)/sts/runs.status)" = 0 || { echo "FAIL: a run failed"; exit 1; }

# ------------------------------------------------------------------------------
# Angle of arrival
# ------------------------------------------------------------------------------
# Measured figures only: the requirements set no target for them.
target-aoa:
	rm -rf $(TARGET_BUILD)/aoa
	$(PYTHON) dv/scripts/aoa_targets.py runs --runs $(AOA_RUNS) --frames $(AOA_FRAMES) \
	  --log2n $(AOA_LOG2N) --first-seed 7001 --out $(TARGET_BUILD)/aoa/runs.yaml
	$(PYTHON) dv/scripts/run_tests.py -j $(AOA_JOBS) --timeout $(TARGET_TIMEOUT) \
	  --lists $(TARGET_BUILD)/aoa/runs.yaml --build $(TARGET_BUILD)/aoa; \
	  echo $$? > $(TARGET_BUILD)/aoa/runs.status
	$(PYTHON) dv/scripts/aoa_targets.py score $(TARGET_BUILD)/aoa --runs $(AOA_RUNS) \
	  --frames $(shell echo $$(($(AOA_RUNS) * $(AOA_FRAMES))))
	@test "$$(cat $(TARGET_BUILD)/aoa/runs.status)" = 0 || { echo "FAIL: a run failed"; exit 1; }
