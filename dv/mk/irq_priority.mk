# Every external interrupt line pending at once, taken in priority order
# programs.mk and top.mk are read after this file, so the paths are spelled out here.
IRQ_PRIORITY_ELF  = $(BUILD)/programs/irq_priority.elf
IRQ_PRIORITY_RUNS = $(BUILD)/harness/runs/irq_priority

.PHONY: test-top-irq-priority

.SECONDEXPANSION:
test-top-irq-priority: $$(HARNESS_BIN) $$(MODEL_BIN) $$(IRQ_PRIORITY_ELF) dv/scripts/top_tests.py
	python3 dv/scripts/top_tests.py irq-priority --harness $(HARNESS_BIN) --elf $(IRQ_PRIORITY_ELF) \
	    --out $(IRQ_PRIORITY_RUNS) --seed irq-priority --latency $(HARNESS_LATENCY)

TOP_TESTS += test-top-irq-priority
