# top.mk, model.mk and programs.mk are read after this file, so the paths
# used as prerequisites are spelled out here.
APB_REGS_HARNESS = $(BUILD)/harness/obj/gs_harness
APB_REGS_MODEL   = $(BUILD)/model-ref/gs_ref_model
APB_REGS_SMOKE   = $(BUILD)/harness/programs/smoke.elf
APB_REGS_DCT     = $(BUILD)/programs/dct.elf
APB_REGS_CASES  := dv/tests/cases/apb
APB_REGS_RUNS    = $(BUILD)/harness/runs/apb_regs

# One schedule on one program: name, program, boot_run_i strap, further
# harness options. With the strap low the harness holds the core and loads
# the program over the window. A copy of the run with one pslverr inverted
# must fail the check.
apb_regs_run = dv/scripts/run_top_test.sh $(APB_REGS_HARNESS) $(2) $(APB_REGS_RUNS)/$(1) \
    +seed=apb-regs-$(subst _,-,$(1)) +axi_latency=$(HARNESS_LATENCY) +max_cycles=100000 \
    +load=$(if $(filter 1,$(3)),access,apb) +apb=$(APB_REGS_CASES)/$(1).apb +apb_dump $(4) && \
    python3 dv/model/check_events.py apb-regs $(APB_REGS_RUNS)/$(1)/events.log \
    --schedule $(APB_REGS_CASES)/$(1).apb --boot-run $(3) --control

# Two system resets, the first one meeting a write in its access phase
APB_REGS_RESETS := +reset_at=3000:4,5000:4

.PHONY: test-top-apb-regs

test-top-apb-regs: $(APB_REGS_HARNESS) $(APB_REGS_MODEL) $(APB_REGS_SMOKE) $(APB_REGS_DCT) \
    $(wildcard $(APB_REGS_CASES)/*.apb) dv/model/check_events.py
	@passed=0; failed=0; \
	if $(call apb_regs_run,core_held,$(APB_REGS_SMOKE),0); \
	then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	if $(call apb_regs_run,core_running,$(APB_REGS_DCT),1); \
	then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	if $(call apb_regs_run,reset_traffic,$(APB_REGS_SMOKE),1,$(APB_REGS_RESETS)); \
	then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	if $(call apb_regs_run,strobes,$(APB_REGS_DCT),0); \
	then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	echo "test-top-apb-regs: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

TOP_TESTS += test-top-apb-regs
