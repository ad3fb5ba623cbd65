# PPS high across the power-up reset, then one falling and one rising edge
PPS_RESET_ELF  := $(PROG_BUILD)/pps_reset.elf
PPS_RESET_RUNS := $(BUILD)/harness/runs/pps_reset

$(PPS_RESET_ELF): $(PROG_DIR)/pps_reset/pps_reset.S $(PROG_COMMON) $(PROG_HEADERS) | programs-toolchain
	@mkdir -p $(@D)
	$(RV_CC) $(PROG_CFLAGS) $(PROG_LDFLAGS) -o $@ $(PROG_COMMON) $<

.PHONY: test-top-pps-reset

.SECONDEXPANSION:

test-top-pps-reset: $$(HARNESS_BIN) $$(MODEL_BIN) $(PPS_RESET_ELF) dv/scripts/window_cases.py | $$(SPIKE_PLUGIN)
	python3 dv/scripts/window_cases.py pps-reset --harness $(HARNESS_BIN) --elf $(PPS_RESET_ELF) \
	    --out $(PPS_RESET_RUNS) --jobs $(JOBS)
TOP_TESTS += test-top-pps-reset
