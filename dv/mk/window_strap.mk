# Core held on the strap with a committed DTCM store in its open interval
STRAP_WINDOW_ELF  := $(PROG_BUILD)/strap_window.elf
STRAP_WINDOW_RUNS := $(BUILD)/harness/runs/strap_window

$(STRAP_WINDOW_ELF): $(PROG_DIR)/strap_window/strap_window.S $(PROG_COMMON) $(PROG_HEADERS) | programs-toolchain
	@mkdir -p $(@D)
	$(RV_CC) $(PROG_CFLAGS) $(PROG_LDFLAGS) -o $@ $(PROG_COMMON) $<

.PHONY: test-top-strap-window

.SECONDEXPANSION:

test-top-strap-window: $$(HARNESS_BIN) $$(MODEL_BIN) $(STRAP_WINDOW_ELF) dv/scripts/window_cases.py | $$(SPIKE_PLUGIN)
	python3 dv/scripts/window_cases.py strap-hold --harness $(HARNESS_BIN) --elf $(STRAP_WINDOW_ELF) \
	    --out $(STRAP_WINDOW_RUNS) --jobs $(JOBS)
TOP_TESTS += test-top-strap-window
