# Checkpoint interval closes seen through rollback targets at the top level
# programs.mk and top.mk are read after this file, so the paths are spelled out here.
INTERVALS_ELF  = $(BUILD)/programs/interval.elf
INTERVALS_RUNS = $(BUILD)/harness/runs/intervals

.PHONY: test-top-intervals

.SECONDEXPANSION:
test-top-intervals: $$(HARNESS_BIN) $$(MODEL_BIN) $$(INTERVALS_ELF) dv/scripts/top_tests.py
	python3 dv/scripts/top_tests.py intervals --harness $(HARNESS_BIN) --elf $(INTERVALS_ELF) \
	    --nm $(RV_PREFIX)nm --out $(INTERVALS_RUNS) --seed intervals --latency $(HARNESS_LATENCY)

TOP_TESTS += test-top-intervals
