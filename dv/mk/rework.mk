# Sub-word DTCM drains, access decisions in X, branch operands from decode and register file reports
# top.mk is read after this file, so the harness path is spelled out here.
REWORK_DIR     := dv/tests/cases/rework
REWORK_RUNS     = $(BUILD)/harness/runs/rework
REWORK_HARNESS  = $(BUILD)/harness/obj/gs_harness
REWORK_CHECK    = python3 dv/scripts/top_tests.py
REWORK_CC       = --cc $(RV_CC) --cflags "$(PROG_CFLAGS) $(PROG_LDFLAGS)" --crt0 $(PROG_COMMON)
REWORK_TESTS   := test-top-branch-operands test-top-access-x test-top-subword-drain test-top-drain-order \
                  test-top-regfile-reads test-top-rollback-drain test-top-scrub-drain test-top-window-held

.PHONY: $(REWORK_TESTS)

$(PROG_BUILD)/rework_%.elf: $(REWORK_DIR)/%.S $(PROG_COMMON) $(PROG_HEADERS) | programs-toolchain
	@mkdir -p $(@D)
	$(RV_CC) $(PROG_CFLAGS) $(PROG_LDFLAGS) -o $@ $(PROG_COMMON) $<

# Every program under three AXI latencies, then a planted copy that must fail
test-top-branch-operands test-top-access-x test-top-subword-drain: test-top-%: \
    $(REWORK_HARNESS) $(MODEL_BIN) $(PROG_BUILD)/rework_$$(subst -,_,$$*).elf
	$(REWORK_CHECK) program --harness $(REWORK_HARNESS) --elf $(PROG_BUILD)/rework_$(subst -,_,$*).elf \
	    --source $(REWORK_DIR)/$(subst -,_,$*).S --out $(REWORK_RUNS)/$* $(REWORK_CC)

test-top-drain-order: $(REWORK_HARNESS) $(MODEL_BIN) $(PROG_BUILD)/rework_subword_drain.elf
	$(REWORK_CHECK) drains --harness $(REWORK_HARNESS) --elf $(PROG_BUILD)/rework_subword_drain.elf \
	    --out $(REWORK_RUNS)/drain_order

test-top-regfile-reads: $(REWORK_HARNESS) $(MODEL_BIN) $(PROG_BUILD)/rework_regfile_reads.elf
	$(REWORK_CHECK) regfile --harness $(REWORK_HARNESS) --elf $(PROG_BUILD)/rework_regfile_reads.elf \
	    --nm $(RV_PREFIX)nm --out $(REWORK_RUNS)/regfile_reads

test-top-rollback-drain: $(REWORK_HARNESS) $(MODEL_BIN) $(PROG_BUILD)/rework_rollback_drain.elf
	$(REWORK_CHECK) rollback-drain --harness $(REWORK_HARNESS) --elf $(PROG_BUILD)/rework_rollback_drain.elf \
	    --nm $(RV_PREFIX)nm --out $(REWORK_RUNS)/rollback_drain

test-top-scrub-drain: $(REWORK_HARNESS) $(MODEL_BIN) $(PROG_BUILD)/rework_scrub_drain.elf
	$(REWORK_CHECK) scrub --harness $(REWORK_HARNESS) --elf $(PROG_BUILD)/rework_scrub_drain.elf \
	    --source $(REWORK_DIR)/scrub_drain.S --out $(REWORK_RUNS)/scrub_drain $(REWORK_CC)

# Loaded over the DTCM window with the core held, under three AXI latencies.
# The planted copy expects another first window word and must stop with code 1.
test-top-window-held: $(REWORK_HARNESS) $(MODEL_BIN) $(PROG_BUILD)/rework_window_held.elf
	$(REWORK_CHECK) program --harness $(REWORK_HARNESS) --elf $(PROG_BUILD)/rework_window_held.elf \
	    --source $(REWORK_DIR)/window_held.S --out $(REWORK_RUNS)/window_held --load apb --max-cycles 200000 \
	    $(REWORK_CC)

TOP_TESTS += $(REWORK_TESTS)
