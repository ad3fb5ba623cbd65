# Directed top-level programs, checked by the harness, the reference model, Spike and event checks
DIRECTED_RUNS  := $(BUILD)/harness/runs/directed
CHECK_EVENTS   := python3 dv/model/check_events.py

# <program>:<seed>:<AXI latency range>
DIRECTED_CASES := store_load:store-load-calm:0:0 store_load:store-load-short:0:6 store_load:store-load-slow:4:24 \
                  csr_branch:csr-branch:0:6 \
                  axi_load_use:axi-load-use-calm:0:0 axi_load_use:axi-load-use-short:0:6 \
                  axi_load_use:axi-load-use-slow:5:30 axi_load_use:axi-load-use-wide:0:60 \
                  device:device-calm:0:0 device:device-short:0:6 device:device-slow:3:40 \
                  fence_order:fence-order-short:0:6 fence_order:fence-order-slow:8:40 \
                  wfi_order:wfi-order-short:0:6 wfi_order:wfi-order-slow:10:50 \
                  irq_latency:irq-latency-calm:0:0 irq_latency:irq-latency-short:0:6 irq_latency:irq-latency-slow:4:30

# Events checks per program: <program>:<check>:<fewest cases>
DIRECTED_EVENT_CHECKS := fence_order:fence-order:27 wfi_order:wfi-order:12 irq_latency:irq-latency:240

# The three workload programs, whole, against the model and Spike
WORKLOAD_CASES := dct:dct-short:0:6 ctrl_loop:ctrl-loop-short:0:6 dev_exerciser:dev-exerciser-short:0:6 \
                  dev_exerciser:dev-exerciser-slow:4:30

TOP_TESTS += test-top-directed test-top-workloads

.PHONY: test-top-directed test-model-checks test-top-workloads

# Every case runs in a bash of its own, JOBS at a time, and ends its output
# with PASS or FAIL and its seed. The outputs are then printed in case order.
define directed_runs
@mkdir -p $(2) && rm -f $(2)/*.out
@printf '%s\n' $(1) | xargs -P $(JOBS) -I{} bash -c 'IFS=: read -r program seed low high <<< "{}"; \
  run=$(2)/$$seed; ok=1; \
  { dv/scripts/run_top_test.sh $(BUILD)/harness/obj/gs_harness $(BUILD)/programs/$(3)$$program.elf $$run \
      +seed=$$seed +axi_latency=$$low:$$high +max_cycles=$(4) || ok=0; \
    for check in $(DIRECTED_EVENT_CHECKS); do \
      IFS=: read -r name kind count <<< "$$check"; \
      [ "$$name" = "$$program" ] || continue; \
      $(CHECK_EVENTS) $$kind $$run/events.log --min-count $$count || ok=0; \
    done; \
    [ $$ok -eq 1 ] && echo "PASS $$seed" || echo "FAIL $$seed"; } > $$run.out 2>&1' || true
endef

# Prints the outputs of the cases and counts the passes
define directed_tally
for case in $(1); do \
  seed=$$(echo $$case | cut -d: -f2); sed '$$d' $(2)/$$seed.out 2> /dev/null; \
  if [ "$$(tail -n 1 $(2)/$$seed.out 2> /dev/null)" = "PASS $$seed" ]; then passed=$$((passed + 1)); \
  else failed=$$((failed + 1)); echo "FAIL $$seed"; fi; \
done
endef

test-top-workloads: $(BUILD)/harness/obj/gs_harness $(BUILD)/model-ref/gs_ref_model programs
	$(call directed_runs,$(WORKLOAD_CASES),$(BUILD)/harness/runs/workloads,,2000000)
	@passed=0; failed=0; \
	$(call directed_tally,$(WORKLOAD_CASES),$(BUILD)/harness/runs/workloads); \
	if python3 dv/scripts/dct.py check --elf $(BUILD)/programs/dct.elf \
	    --commits $(BUILD)/harness/runs/workloads/dct-short/commits.log; \
	then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	echo "test-top-workloads: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# This file is read before top.mk and model.mk, so the binaries are named here in full
test-top-directed: $(BUILD)/harness/obj/gs_harness $(BUILD)/model-ref/gs_ref_model programs
	$(call directed_runs,$(DIRECTED_CASES),$(DIRECTED_RUNS),directed_,500000)
	@passed=0; failed=0; \
	$(call directed_tally,$(DIRECTED_CASES),$(DIRECTED_RUNS)); \
	echo "test-top-directed: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Every check of the model and of the events checks must fail on an edited copy of a clean run
EDITED_RUNS := store-load:store_load:store-load-short device:device:device-short \
               irq-latency:irq_latency:irq-latency-short wfi-order:wfi_order:wfi-order-short \
               fence-order:fence_order:fence-order-short

TOP_TESTS += test-model-checks

test-model-checks: test-top-directed
	python3 dv/model/edited_logs.py --model $(BUILD)/model-ref/gs_ref_model \
	    $(foreach run,$(EDITED_RUNS),--run $(word 1,$(subst :, ,$(run))):$(BUILD)/programs/directed_$(word 2,$(subst :, ,$(run))).elf:$(DIRECTED_RUNS)/$(word 3,$(subst :, ,$(run)))) \
	    $(EDITED_SPEC_RUNS)
