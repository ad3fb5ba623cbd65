# Sub-word DTCM drains, access decisions in X, branch operands from decode and register file reports
# top.mk is read after this file, so the harness path is spelled out here.
REWORK_DIR     := dv/tests/cases/rework
REWORK_RUNS     = $(BUILD)/harness/runs/rework
REWORK_HARNESS  = $(BUILD)/harness/obj/gs_harness
REWORK_CHECK    = python3 dv/scripts/rework_checks.py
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
	$(REWORK_CHECK) rollback --harness $(REWORK_HARNESS) --elf $(PROG_BUILD)/rework_rollback_drain.elf \
	    --nm $(RV_PREFIX)nm --out $(REWORK_RUNS)/rollback_drain

test-top-scrub-drain: $(REWORK_HARNESS) $(MODEL_BIN) $(PROG_BUILD)/rework_scrub_drain.elf
	$(REWORK_CHECK) scrub --harness $(REWORK_HARNESS) --elf $(PROG_BUILD)/rework_scrub_drain.elf \
	    --source $(REWORK_DIR)/scrub_drain.S --out $(REWORK_RUNS)/scrub_drain $(REWORK_CC)

# Loaded over the DTCM window with the core held, under three AXI latencies.
# The planted copy expects another first window word and must stop with code 1.
WINDOW_HELD_RUNS     = $(REWORK_RUNS)/window_held
WINDOW_HELD_PLANTED  = $(WINDOW_HELD_RUNS)/planted
WINDOW_HELD_CASES   := calm:0:0 short:0:6 slow:4:30

test-top-window-held: $(REWORK_HARNESS) $(MODEL_BIN) $(PROG_BUILD)/rework_window_held.elf
	@set -e; for case in $(WINDOW_HELD_CASES); do \
	  IFS=: read -r label low high <<< "$$case"; \
	  dv/scripts/run_top_test.sh $(REWORK_HARNESS) $(PROG_BUILD)/rework_window_held.elf \
	    $(WINDOW_HELD_RUNS)/$$label +seed=window-held-$$label +axi_latency=$$low:$$high \
	    +max_cycles=200000 +load=apb; \
	done
	@rm -rf $(WINDOW_HELD_PLANTED) && mkdir -p $(WINDOW_HELD_PLANTED)
	sed 's/li      t1, 0x1F2E3D4C/li      t1, 0x1F2E3D4D/' $(REWORK_DIR)/window_held.S \
	  > $(WINDOW_HELD_PLANTED)/window_held.S
	$(RV_CC) $(PROG_CFLAGS) $(PROG_LDFLAGS) -o $(WINDOW_HELD_PLANTED)/window_held.elf \
	  $(PROG_COMMON) $(WINDOW_HELD_PLANTED)/window_held.S
	@if $(REWORK_HARNESS) +elf=$(WINDOW_HELD_PLANTED)/window_held.elf +out=$(WINDOW_HELD_PLANTED) \
	    +seed=window-held-planted +axi_latency=0:6 +max_cycles=200000 +load=apb \
	    > $(WINDOW_HELD_PLANTED)/harness.out 2>&1; then \
	  echo "FAIL test-top-window-held: planted copy passed"; exit 1; fi
	@grep -q 'status=fail code=1$$' $(WINDOW_HELD_PLANTED)/events.log || \
	  { echo "FAIL test-top-window-held: planted copy did not stop with code 1"; exit 1; }
	@echo "PASS test-top-window-held: 3 runs, planted copy caught"

TOP_TESTS += $(REWORK_TESTS)
