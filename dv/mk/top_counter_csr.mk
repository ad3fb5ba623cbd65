# Counter CSRs at the top level: mcounteren, instret, and the low words of
# mcycle and minstret, against Spike and the reference model
COUNTER_CSR_ELF := $(PROG_BUILD)/counter_csr.elf
COUNTER_CSR_RUN := $(HARNESS_RUNS)/counter_csr
COUNTER_HALVES_ELF := $(PROG_BUILD)/counter_halves.elf
COUNTER_HALVES_RUN := $(HARNESS_RUNS)/counter_halves

.PHONY: test-top-counter-csr

$(COUNTER_CSR_ELF): $(PROG_DIR)/counter_csr/counter_csr.S $(PROG_COMMON) $(PROG_HEADERS) | programs-toolchain
	@mkdir -p $(@D)
	$(RV_CC) $(PROG_CFLAGS) $(PROG_LDFLAGS) -o $@ $(PROG_COMMON) $<

$(COUNTER_HALVES_ELF): $(PROG_DIR)/counter_halves/counter_halves.S $(PROG_COMMON) $(PROG_HEADERS) | programs-toolchain
	@mkdir -p $(@D)
	$(RV_CC) $(PROG_CFLAGS) $(PROG_LDFLAGS) -o $@ $(PROG_COMMON) $<

# Each run is checked against Spike and the model, then each planted counter
# read fault must be reported at its own PC by the model or by the Spike
# comparison. A run that does not reach TOHOST within +max_cycles fails on the
# harness's cycle watchdog.
test-top-counter-csr: $(HARNESS_BIN) $(MODEL_BIN) $(COUNTER_CSR_ELF) $(COUNTER_HALVES_ELF)
	@status=0; \
	$(RUN_TOP_TEST) $(HARNESS_BIN) $(COUNTER_CSR_ELF) $(COUNTER_CSR_RUN) \
	    +seed=counter-csr +axi_latency=$(HARNESS_LATENCY) +max_cycles=50000 || status=1; \
	$(RUN_TOP_TEST) $(HARNESS_BIN) $(COUNTER_HALVES_ELF) $(COUNTER_HALVES_RUN) \
	    +seed=counter-halves +axi_latency=$(HARNESS_LATENCY) +max_cycles=50000 || status=1; \
	python3 dv/model/edited_logs.py --model $(MODEL_BIN) \
	    --run counter-csr:$(COUNTER_CSR_ELF):$(COUNTER_CSR_RUN) \
	    --run counter-halves:$(COUNTER_HALVES_ELF):$(COUNTER_HALVES_RUN) || status=1; \
	exit $$status

TOP_TESTS += test-top-counter-csr
