# Reset rules and same-resource rows of the interface specification at the top level
# top.mk is read after this file, so the harness paths are spelled out here.
SPEC_HARNESS   = $(BUILD)/harness/obj/gs_harness
SPEC_MODEL     = $(BUILD)/model-ref/gs_ref_model
SPEC_SMOKE     = $(BUILD)/harness/programs/smoke.elf
SPEC_RUNS      = $(BUILD)/harness/runs/spec
SPEC_ORDER_ELF := $(PROG_BUILD)/axi_order_partial_store_load.elf
SPEC_TIMEBASE_ELF := $(BUILD)/harness/programs/timebase_keep.elf
SPEC_INTERVAL_ELF := $(BUILD)/harness/programs/first_interval.elf
SPEC_IRQ_ELF   := $(PROG_BUILD)/irq_wait.elf

# <seed>:<AXI latency range>. Every trap entry is timed from the line, and at
# least 10 interrupts must meet a waiting store and 4 a waiting PMP write.
SPEC_IRQ_CASES := irq-wait-short:0:6 irq-wait-slow:4:24 irq-wait-wide:10:60
SPEC_IRQ_CHECK  = python3 dv/model/check_events.py irq-latency $$run/events.log --min-count 144 && \
                  python3 dv/model/check_events.py irq-wait $$run/events.log --min-count 10 --min-pmp 4

# <program>:<seed>:<AXI latency range>
SPEC_ORDER_CASES := axi_order_partial_store_load:axi-order-calm:0:0 \
                    axi_order_partial_store_load:axi-order-short:0:6 \
                    axi_order_partial_store_load:axi-order-slow:4:24 \
                    axi_order_partial_store_load:axi-order-wide:0:60

.PHONY: test-spec-reset test-spec-axi-order test-spec-fetch-scrub test-spec-irq-wait

$(SPEC_ORDER_ELF): dv/tests/cases/axi_order/partial_store_load.S $(PROG_COMMON) $(PROG_HEADERS) | programs-toolchain
	@mkdir -p $(@D)
	$(RV_CC) $(PROG_CFLAGS) $(PROG_LDFLAGS) -o $@ $(PROG_COMMON) $<

$(SPEC_IRQ_ELF): dv/tests/cases/irq_wait/irq_wait.S $(PROG_COMMON) $(PROG_HEADERS) | programs-toolchain
	@mkdir -p $(@D)
	$(RV_CC) $(PROG_CFLAGS) $(PROG_LDFLAGS) -o $@ $(PROG_COMMON) $<

# Bare programs at the reset PC, so every run after a reset takes the same path
$(SPEC_TIMEBASE_ELF) $(SPEC_INTERVAL_ELF): $(BUILD)/harness/programs/%.elf: dv/tests/cases/reset_edge/%.S
	@mkdir -p $(@D)
	$(RV_PREFIX)gcc -march=rv32imc_zicsr -mabi=ilp32 -nostdlib -Wl,-N -Wl,--no-warn-rwx-segments \
	    -Ttext=0x10000000 -o $@ $<

test-spec-reset: $(SPEC_HARNESS) $(SPEC_MODEL) $(SPEC_SMOKE) $(RESET_TRAFFIC_ELF) $(SPEC_TIMEBASE_ELF) \
    $(SPEC_INTERVAL_ELF) dv/scripts/top_tests.py
	python3 dv/scripts/top_tests.py spec-reset --harness $(SPEC_HARNESS) --smoke $(SPEC_SMOKE) \
	    --traffic $(RESET_TRAFFIC_ELF) --timebase $(SPEC_TIMEBASE_ELF) \
	    --first-interval $(SPEC_INTERVAL_ELF) --out $(SPEC_RUNS)/reset

test-spec-axi-order: $(SPEC_HARNESS) $(SPEC_MODEL) $(SPEC_ORDER_ELF) programs dv/model/check_events.py
	@passed=0; failed=0; \
	for case in $(SPEC_ORDER_CASES); do \
	  IFS=: read -r program seed low high <<< "$$case"; \
	  run=$(SPEC_RUNS)/axi_order/$$seed; \
	  if dv/scripts/run_top_test.sh $(SPEC_HARNESS) $(PROG_BUILD)/$$program.elf $$run \
	      +seed=$$seed +axi_latency=$$low:$$high +axi_wait +max_cycles=300000 && \
	    python3 dv/model/check_events.py axi-order $$run/events.log --min-count 24; \
	  then passed=$$((passed + 1)); else failed=$$((failed + 1)); echo "FAIL $$seed"; fi; \
	done; \
	echo "test-spec-axi-order: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Programs with mispredicted branches and traps, so that walk slots meet
# fetches after a redirect. Each run must see at least 10 such meetings, and
# a walk slot planted one cycle late in a copy of its trace must be reported.
SPEC_FETCH_CASES := isa_branch ctrl_loop

test-spec-fetch-scrub: $(SPEC_HARNESS) $(SPEC_MODEL) programs dv/model/check_events.py
	@passed=0; failed=0; \
	for program in $(SPEC_FETCH_CASES); do \
	  run=$(SPEC_RUNS)/fetch_scrub/$$program; \
	  if dv/scripts/run_top_test.sh $(SPEC_HARNESS) $(PROG_BUILD)/$$program.elf $$run \
	      +seed=spec-fetch-scrub +axi_latency=0:6 +max_cycles=2000000 +tcm_trace && \
	    python3 dv/model/check_events.py fetch-scrub $$run/events.log --min-count 10 --control; \
	  then passed=$$((passed + 1)); else failed=$$((failed + 1)); echo "FAIL $$program"; fi; \
	done; \
	echo "test-spec-fetch-scrub: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

test-spec-irq-wait: $(SPEC_HARNESS) $(SPEC_MODEL) $(SPEC_IRQ_ELF) dv/model/check_events.py
	$(call top_cases,$(SPEC_IRQ_ELF),$(SPEC_RUNS)/irq_wait,$(SPEC_IRQ_CASES),+max_cycles=500000,$(SPEC_IRQ_CHECK))

# The order checks must also fail on edited copies of one run each
EDITED_SPEC_RUNS = --run axi-order:$(SPEC_ORDER_ELF):$(SPEC_RUNS)/axi_order/axi-order-short \
                   --run irq-wait:$(SPEC_IRQ_ELF):$(SPEC_RUNS)/irq_wait/irq-wait-short
test-model-checks: test-spec-axi-order test-spec-irq-wait

TOP_TESTS += test-spec-reset test-spec-axi-order test-spec-fetch-scrub test-spec-irq-wait
