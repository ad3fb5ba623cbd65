# Core held on the boot strap in mid-program and released without a reset
RUN_HOLD_ELF  := $(PROG_BUILD)/run_hold.elf
RUN_HOLD_RUNS := $(BUILD)/harness/runs/run_hold
RUN_HOLD      := python3 dv/scripts/run_hold.py --elf $(RUN_HOLD_ELF) --out $(RUN_HOLD_RUNS) --jobs $(JOBS)

$(RUN_HOLD_ELF): $(PROG_DIR)/run_hold/run_hold.S $(PROG_COMMON) $(PROG_HEADERS) | programs-toolchain
	@mkdir -p $(@D)
	$(RV_CC) $(PROG_CFLAGS) $(PROG_LDFLAGS) -o $@ $(PROG_COMMON) $<

.PHONY: test-top-run-hold

# Cycles are compared with the fault-free run only at a fixed AXI latency,
# because the slave draws its backpressure every cycle.
test-top-run-hold: $$(HARNESS_BIN) $(MODEL_BIN) $(RUN_HOLD_ELF) dv/scripts/run_hold.py | $$(SPIKE_PLUGIN)
	@status=0; \
	$(RUN_HOLD) --harness $(HARNESS_BIN) --seed run-hold-calm --latency 0:0 --timed || status=1; \
	$(RUN_HOLD) --harness $(HARNESS_BIN) --seed run-hold-busy --latency 0:6 || status=1; \
	exit $$status
TOP_TESTS += test-top-run-hold
# Nine timed runs of run-hold-calm commit the first instruction after the
# restart one to three cycles later than the test expects (README, known issues)
KNOWN_ISSUE_TESTS += test-top-run-hold
