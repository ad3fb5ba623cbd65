# An AXI memory load after a FENCE whose older store waits for a late write response
# programs.mk and top.mk are read after this file, so the paths are spelled out here.
FENCE_LOAD_ELF  := $(BUILD)/programs/fence_load.elf
FENCE_LOAD_RUNS := $(BUILD)/harness/runs/fence_load

# <seed>:<AXI latency range>. The slave answers every write at least 12 cycles
# after its handshake, so each load reaches M while its FENCE still waits.
FENCE_LOAD_CASES := fence-load-late:30:30 fence-load-wide:12:40

.PHONY: test-top-fence-load

$(FENCE_LOAD_ELF): dv/tests/cases/fence_load/fence_load.S dv/tests/cases/common/crt0.S \
    $(wildcard dv/tests/cases/common/*.h) dv/tests/cases/common/link.ld | programs-toolchain
	@mkdir -p $(@D)
	$(RV_CC) $(PROG_CFLAGS) $(PROG_LDFLAGS) -o $@ $(PROG_COMMON) $<

test-top-fence-load: $(BUILD)/harness/obj/gs_harness $(BUILD)/model-ref/gs_ref_model $(FENCE_LOAD_ELF) \
    dv/model/check_events.py
	@passed=0; failed=0; \
	for case in $(FENCE_LOAD_CASES); do \
	  IFS=: read -r seed low high <<< "$$case"; \
	  run=$(FENCE_LOAD_RUNS)/$$seed; \
	  if dv/scripts/run_top_test.sh $(BUILD)/harness/obj/gs_harness $(FENCE_LOAD_ELF) $$run \
	      +seed=$$seed +axi_latency=$$low:$$high +axi_wait +max_cycles=100000 && \
	    python3 dv/model/check_events.py fence-order $$run/events.log --min-count 8; \
	  then passed=$$((passed + 1)); else failed=$$((failed + 1)); echo "FAIL $$seed"; fi; \
	done; \
	echo "test-top-fence-load: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

TOP_TESTS += test-top-fence-load
