# Counter CSRs at the top level: mcounteren, instret, and the low words of
# mcycle and minstret, against Spike and the reference model
COUNTER_CSR_ELF := $(PROG_BUILD)/counter_csr.elf
COUNTER_CSR_RUN := $(HARNESS_RUNS)/counter_csr

.PHONY: test-top-counter-csr

$(COUNTER_CSR_ELF): $(PROG_DIR)/counter_csr/counter_csr.S $(PROG_COMMON) $(PROG_HEADERS) | programs-toolchain
	@mkdir -p $(@D)
	$(RV_CC) $(PROG_CFLAGS) $(PROG_LDFLAGS) -o $@ $(PROG_COMMON) $<

# The reference model does not end on this run, so the run is cut off after
# 90 seconds. A time-out fails the test.
test-top-counter-csr: $(HARNESS_BIN) $(MODEL_BIN) $(COUNTER_CSR_ELF)
	timeout 90 $(RUN_TOP_TEST) $(HARNESS_BIN) $(COUNTER_CSR_ELF) $(COUNTER_CSR_RUN) \
	    +seed=counter-csr +axi_latency=$(HARNESS_LATENCY) +max_cycles=50000

# Spike, run with --isa=rv32imc, reads mcounteren as zero after a write of
# one, and the reference model counts the instruction that writes minstret.
# Both are listed in the README's known issues.
TOP_TESTS += test-top-counter-csr
KNOWN_ISSUE_TESTS += test-top-counter-csr
