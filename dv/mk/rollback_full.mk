# Rollback with an AXI device read outstanding and the store buffer full
# programs.mk and top.mk are read after this file, so the paths are spelled out here.
ROLLBACK_FULL_ELF  = $(BUILD)/programs/rollback_full.elf
ROLLBACK_FULL_RUNS = $(BUILD)/harness/runs/rollback_full

.PHONY: test-top-rollback-full

# Slow responses keep the device read on the bus while the buffer fills.
.SECONDEXPANSION:
test-top-rollback-full: $$(HARNESS_BIN) $$(MODEL_BIN) $$(ROLLBACK_FULL_ELF) dv/scripts/top_tests.py
	python3 dv/scripts/top_tests.py rollback-full --harness $(HARNESS_BIN) --elf $(ROLLBACK_FULL_ELF) \
	    --nm $(RV_PREFIX)nm --out $(ROLLBACK_FULL_RUNS) --seed rollback-full --latency 30:40

TOP_TESTS += test-top-rollback-full
