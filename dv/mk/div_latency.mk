# Divider latency at the top level, with corner operands back to back
# programs.mk and top.mk are read after this file, so the paths are spelled out here.
DIV_LATENCY_ELF  = $(BUILD)/programs/div_latency.elf
DIV_LATENCY_RUNS = $(BUILD)/harness/runs/div_latency

.PHONY: test-top-div-latency

.SECONDEXPANSION:
test-top-div-latency: $$(HARNESS_BIN) $$(MODEL_BIN) $$(DIV_LATENCY_ELF) dv/scripts/top_tests.py
	python3 dv/scripts/top_tests.py div-latency --harness $(HARNESS_BIN) --elf $(DIV_LATENCY_ELF) \
	    --out $(DIV_LATENCY_RUNS) --seed div-latency --latency $(HARNESS_LATENCY)

TOP_TESTS += test-top-div-latency
