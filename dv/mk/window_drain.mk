# Drain time-out of a running core with an AXI write response held, then the load window
DRAIN_WINDOW_ELF  := $(PROG_BUILD)/drain_window.elf
DRAIN_WINDOW_RUNS := $(BUILD)/harness/runs/drain_window

$(DRAIN_WINDOW_ELF): $(PROG_DIR)/drain_window/drain_window.S $(PROG_COMMON) $(PROG_HEADERS) | programs-toolchain
	@mkdir -p $(@D)
	$(RV_CC) $(PROG_CFLAGS) $(PROG_LDFLAGS) -o $@ $(PROG_COMMON) $<

.PHONY: test-top-drain-window

.SECONDEXPANSION:

test-top-drain-window: $$(HARNESS_BIN) $$(MODEL_BIN) $(DRAIN_WINDOW_ELF) dv/scripts/window_cases.py | $$(SPIKE_PLUGIN)
	python3 dv/scripts/window_cases.py drain-timeout --harness $(HARNESS_BIN) --elf $(DRAIN_WINDOW_ELF) \
	    --out $(DRAIN_WINDOW_RUNS) --jobs $(JOBS)
TOP_TESTS += test-top-drain-window
