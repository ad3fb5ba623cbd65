# Safety manager log overflow at the top level
# The spin program and the harness are named in counters_top.mk and top.mk,
# so the prerequisites are expanded a second time.
LOG_OVERFLOW_RUNS = $(BUILD)/harness/runs/log_overflow

.PHONY: test-top-log-overflow

.SECONDEXPANSION:
test-top-log-overflow: $$(HARNESS_BIN) $$(COUNTER_SPIN) dv/scripts/top_tests.py
	python3 dv/scripts/top_tests.py log-overflow --harness $(HARNESS_BIN) --elf $(COUNTER_SPIN) \
	    --out $(LOG_OVERFLOW_RUNS) --seed log-overflow --latency $(HARNESS_LATENCY)

TOP_TESTS += test-top-log-overflow
