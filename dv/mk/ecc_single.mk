# Single-bit errors in the register file, the journal and the checkpoint banks at the top level
# programs.mk and top.mk are read after this file, so the paths are spelled out here.
ECC_SINGLE_ELF  = $(BUILD)/programs/ecc_single.elf
WRITE_BEHIND_ELF = $(BUILD)/programs/write_behind.elf
ECC_SINGLE_RUNS = $(BUILD)/harness/runs/ecc_single

.PHONY: test-top-ecc-single

# The fault-free run is checked by Spike and the model. The upset run must
# repeat it cycle for cycle with one correction report per upset, and both
# planted controls must be caught. The write-behind program takes its own
# upsets around one register write.
.SECONDEXPANSION:
test-top-ecc-single: $$(HARNESS_BIN) $$(MODEL_BIN) $$(ECC_SINGLE_ELF) $$(WRITE_BEHIND_ELF) dv/scripts/top_tests.py
	python3 dv/scripts/top_tests.py ecc-single --harness $(HARNESS_BIN) --elf $(ECC_SINGLE_ELF) \
	    --write-behind-elf $(WRITE_BEHIND_ELF) --nm $(RV_PREFIX)nm --out $(ECC_SINGLE_RUNS) --seed ecc-single \
	    --latency $(HARNESS_LATENCY)

TOP_TESTS += test-top-ecc-single
