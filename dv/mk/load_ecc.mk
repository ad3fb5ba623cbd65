# Single-bit DTCM errors under every load form, with load-use consumers and forwarded lanes
# programs.mk and top.mk are read after this file, so the paths are spelled out here.
LOAD_ECC_ELF  = $(BUILD)/programs/load_ecc.elf
LOAD_ECC_RUNS = $(BUILD)/harness/runs/load_ecc

.PHONY: test-top-load-ecc

.SECONDEXPANSION:
test-top-load-ecc: $$(HARNESS_BIN) $$(MODEL_BIN) $$(LOAD_ECC_ELF) dv/scripts/top_tests.py
	python3 dv/scripts/top_tests.py load-ecc --harness $(HARNESS_BIN) --elf $(LOAD_ECC_ELF) --nm $(RV_PREFIX)nm \
	    --out $(LOAD_ECC_RUNS) --seed load-ecc --latency $(HARNESS_LATENCY)

TOP_TESTS += test-top-load-ecc
