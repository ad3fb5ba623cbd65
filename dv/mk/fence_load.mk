# An AXI memory load after a FENCE whose older store waits for a late write response
# programs.mk and top.mk are read after this file, so the paths are spelled out here.
FENCE_LOAD_ELF  := $(BUILD)/programs/fence_load.elf
FENCE_LOAD_RUNS := $(BUILD)/harness/runs/fence_load

# <seed>:<AXI latency range>. The slave answers every write at least 12 cycles
# after its handshake, so each load reaches M while its FENCE still waits.
FENCE_LOAD_CASES := fence-load-late:30:30 fence-load-wide:12:40
FENCE_LOAD_CHECK  = python3 dv/model/check_events.py fence-order $$run/events.log --min-count 8

.PHONY: test-top-fence-load

$(FENCE_LOAD_ELF): dv/tests/cases/fence_load/fence_load.S dv/tests/cases/common/crt0.S \
    $(wildcard dv/tests/cases/common/*.h) dv/tests/cases/common/link.ld | programs-toolchain
	@mkdir -p $(@D)
	$(RV_CC) $(PROG_CFLAGS) $(PROG_LDFLAGS) -o $@ $(PROG_COMMON) $<

test-top-fence-load: $(BUILD)/harness/obj/gs_harness $(BUILD)/model-ref/gs_ref_model $(FENCE_LOAD_ELF) \
    dv/model/check_events.py
	$(call top_cases,$(FENCE_LOAD_ELF),$(FENCE_LOAD_RUNS),$(FENCE_LOAD_CASES),+axi_wait +max_cycles=100000,$(FENCE_LOAD_CHECK))

TOP_TESTS += test-top-fence-load
