# An AXI memory load of a word whose older store is released and drained while the load is in M
# programs.mk and top.mk are read after this file, so the paths are spelled out here.
AXI_RELEASE_ELF  := $(BUILD)/programs/axi_release.elf
AXI_RELEASE_RUNS := $(BUILD)/harness/runs/axi_release

# <seed>:<AXI latency range>
AXI_RELEASE_CASES := axi-release-calm:0:0 axi-release-short:0:6 axi-release-slow:4:24
AXI_RELEASE_CHECK  = python3 dv/model/check_events.py axi-order $$run/events.log --min-count 4

.PHONY: test-top-axi-release

$(AXI_RELEASE_ELF): dv/tests/cases/axi_release/axi_release.S dv/tests/cases/common/crt0.S \
    $(wildcard dv/tests/cases/common/*.h) dv/tests/cases/common/link.ld | programs-toolchain
	@mkdir -p $(@D)
	$(RV_CC) $(PROG_CFLAGS) $(PROG_LDFLAGS) -o $@ $(PROG_COMMON) $<

test-top-axi-release: $(BUILD)/harness/obj/gs_harness $(BUILD)/model-ref/gs_ref_model $(AXI_RELEASE_ELF) \
    dv/model/check_events.py
	$(call top_cases,$(AXI_RELEASE_ELF),$(AXI_RELEASE_RUNS),$(AXI_RELEASE_CASES),+axi_wait +max_cycles=100000,$(AXI_RELEASE_CHECK))

TOP_TESTS += test-top-axi-release
