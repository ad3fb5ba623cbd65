SAFETY_UNIT_BUILD := $(BUILD)/safety
SAFETY_UNIT_RTL   := rtl/pkg/gs_pkg.sv rtl/if/gs_apb_if.sv rtl/if/gs_safety_if.sv rtl/if/gs_window_if.sv \
                rtl/common/gs_tmr_reg.sv rtl/common/gs_tmr_flags.sv $(shell cat rtl/safety/safety.f)
SAFETY_UNIT_TB    := dv/tb/safety/tb_gs_safety.vlt dv/tb/safety/tb_gs_safety.sv
# The model is mostly testbench code, and gcc builds it at -O0 in less than half
# the time, while the cases still run in seconds
SAFETY_UNIT_VFLAGS := --x-assign unique --x-initial unique -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"
SAFETY_UNIT_CASES := apb_back_to_back:apb-back-to-back apb_gaps:apb-idle-gaps \
                counters_saturate:counter-flood log_full:log-overflow all_sources:every-slot \
                fatal:fatal-latency invalid_noise:invalid-slot-noise wdt_in_window:wdt-in-window wdt_early:wdt-early-kick \
                wdt_late:wdt-late-kick wdt_reset:wdt-reset-action reset_idle_early:drain-at-once \
                reset_idle_late:drain-late reset_idle_never:drain-time-out run_boot_low:boot-strap-low \
                run_boot_high:boot-strap-high window:window-loads window_drain:window-drain window_strap:window-strap replica_upsets:replica-flips flag_upsets:flag-register-flips meetings:same-cycle \
                random_mix:mix-calm random_mix:mix-reset-storm random_mix:mix-late-fatal

UNIT_TESTS += test-safety

.PHONY: test-safety lint-safety

test-safety: $(SAFETY_UNIT_BUILD)/sim
	@set -e; failed=0; for pair in $(SAFETY_UNIT_CASES); do \
	  test=$${pair%%:*}; name=$${pair##*:}; \
	  seed=$$(printf '%s' "$$name" | cksum | awk '{print $$1 % 2147483647}'); \
	  $(SAFETY_UNIT_BUILD)/sim +test=$$test +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed $(COVERAGE_RUNARGS) \
	    > $(SAFETY_UNIT_BUILD)/$$test-$$name.log 2>&1 || true; \
	  grep -E '^(PASS|FAIL|ERROR)' $(SAFETY_UNIT_BUILD)/$$test-$$name.log | head -n 5; \
	  grep -q '^PASS' $(SAFETY_UNIT_BUILD)/$$test-$$name.log \
	    || { echo "FAIL $$test $$name"; failed=$$((failed + 1)); }; \
	done; \
	echo "test-safety: $$failed failing case(s)"; test $$failed -eq 0

$(SAFETY_UNIT_BUILD)/sim: $(SAFETY_UNIT_RTL) $(SAFETY_UNIT_TB) rtl/safety/safety.f
	@mkdir -p $(SAFETY_UNIT_BUILD)
	$(VSIM) $(SAFETY_UNIT_VFLAGS) --top-module tb_gs_safety -Mdir $(SAFETY_UNIT_BUILD)/obj -o sim $(SAFETY_UNIT_RTL) $(SAFETY_UNIT_TB) \
	  > $(SAFETY_UNIT_BUILD)/build.log 2>&1 || { cat $(SAFETY_UNIT_BUILD)/build.log; exit 1; }
	cp $(SAFETY_UNIT_BUILD)/obj/sim $@

lint-safety:
	$(VERILATOR) --lint-only -Wall --top-module tb_safety_lint rtl/lint/waivers.vlt $(SAFETY_UNIT_RTL) \
	  dv/tb/safety/tb_safety_lint.sv
	$(SLANG) --top tb_safety_lint $(SAFETY_UNIT_RTL) dv/tb/safety/tb_safety_lint.sv --error-limit=20 -Wextra
