# Windowed watchdog at the top level
# The spin program and the harness are named in counters_top.mk and top.mk,
# so the prerequisites are expanded a second time.
WATCHDOG_CASES := dv/tests/cases/watchdog
WATCHDOG_RUNS   = $(BUILD)/harness/runs/watchdog

.PHONY: test-top-watchdog

.SECONDEXPANSION:
test-top-watchdog: $$(HARNESS_BIN) $$(COUNTER_SPIN) $(wildcard $(WATCHDOG_CASES)/*.apb) dv/scripts/top_tests.py
	python3 dv/scripts/top_tests.py watchdog --harness $(HARNESS_BIN) --elf $(COUNTER_SPIN) \
	    --cases $(WATCHDOG_CASES) --out $(WATCHDOG_RUNS) --seed watchdog-window --latency $(HARNESS_LATENCY)

TOP_TESTS += test-top-watchdog
