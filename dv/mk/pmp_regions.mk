# PMP regions 8 to 15, region priority, TOR bounds, MPRV, a locked TOR region and the memory map edges
# programs.mk and top.mk are read after this file, so the paths are spelled out here.
PMP_REGIONS_ELF  = $(BUILD)/programs/pmp_regions.elf
PMP_REGIONS_RUNS = $(BUILD)/harness/runs/pmp_regions

.PHONY: test-top-pmp-regions

.SECONDEXPANSION:
test-top-pmp-regions: $$(HARNESS_BIN) $$(MODEL_BIN) $$(PMP_REGIONS_ELF) dv/scripts/top_tests.py
	python3 dv/scripts/top_tests.py pmp-regions --harness $(HARNESS_BIN) --elf $(PMP_REGIONS_ELF) \
	    --out $(PMP_REGIONS_RUNS) --seed pmp-regions --latency $(HARNESS_LATENCY)

TOP_TESTS += test-top-pmp-regions
