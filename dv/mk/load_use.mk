# Load-use distance of every consumer kind, behind held stages, across a rollback and under interrupts
# programs.mk, model.mk and rework.mk are read after this file, so the paths are spelled out here.
LOAD_USE_SOURCE = dv/tests/cases/load_use/load_use.S
LOAD_USE_ELF    = $(BUILD)/programs/load_use.elf
LOAD_USE_RUNS   = $(BUILD)/harness/runs/load_use

.PHONY: test-top-load-use

# Four AXI latencies, three register file upsets, then two planted copies that must fail
.SECONDEXPANSION:
test-top-load-use: $$(REWORK_HARNESS) $$(MODEL_BIN) $$(LOAD_USE_ELF) dv/scripts/rework_checks.py
	$(REWORK_CHECK) load-use --harness $(REWORK_HARNESS) --elf $(LOAD_USE_ELF) --source $(LOAD_USE_SOURCE) \
	    --nm $(RV_PREFIX)nm --out $(LOAD_USE_RUNS) $(REWORK_CC)

TOP_TESTS += test-top-load-use
