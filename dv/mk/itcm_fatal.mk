# Uncorrectable ITCM words at the top level
# The programs and the harness are named in ecc_single.mk, counters_top.mk and top.mk,
# so the prerequisites are expanded a second time.
ITCM_FATAL_RUNS = $(BUILD)/harness/runs/itcm_fatal
ITCM_FATAL      = python3 dv/scripts/top_tests.py itcm-fatal --harness $(HARNESS_BIN) --elf $(ECC_SINGLE_ELF) \
                  --spin $(COUNTER_SPIN) --nm $(RV_PREFIX)nm --seed itcm-fatal --latency $(HARNESS_LATENCY)

.PHONY: test-top-itcm-fatal test-top-itcm-fatal-mtval

.SECONDEXPANSION:
test-top-itcm-fatal test-top-itcm-fatal-mtval: $$(HARNESS_BIN) $$(ECC_SINGLE_ELF) $$(COUNTER_SPIN) \
    dv/scripts/top_tests.py

test-top-itcm-fatal:
	$(ITCM_FATAL) --out $(ITCM_FATAL_RUNS)

# The trap of an instruction from a bad word must carry the fetch address in
# mtval (writeback specification, traps).
test-top-itcm-fatal-mtval:
	$(ITCM_FATAL) --mtval --out $(ITCM_FATAL_RUNS)_mtval

TOP_TESTS += test-top-itcm-fatal test-top-itcm-fatal-mtval
