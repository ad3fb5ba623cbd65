# Rollbacks swept over journal positions, an end marker drain and a device load return
# top.mk is read after this file, so the harness and model paths take a second expansion.
ROLLBACK_WINDOW_ELF   = $(PROG_BUILD)/rollback_window.elf
ROLLBACK_WINDOW_RUNS  = $(BUILD)/harness/runs/rollback_window
ROLLBACK_WINDOW_TESTS := test-top-journal-positions test-top-end-marker test-top-end-marker-target test-top-device-return \
                         test-top-restore-time

.PHONY: $(ROLLBACK_WINDOW_TESTS)

# One fixed AXI latency per run, so the device accesses of a seed repeat
.SECONDEXPANSION:
$(ROLLBACK_WINDOW_TESTS): test-top-%: $$(HARNESS_BIN) $$(MODEL_BIN) $$(ROLLBACK_WINDOW_ELF) dv/scripts/top_tests.py
	python3 dv/scripts/top_tests.py $* --harness $(HARNESS_BIN) --elf $(ROLLBACK_WINDOW_ELF) \
	    --nm $(RV_PREFIX)nm --out $(ROLLBACK_WINDOW_RUNS)/$* --seed $* --latency 12:12 --max-cycles 60000 --jobs $(JOBS)

TOP_TESTS += $(ROLLBACK_WINDOW_TESTS)
