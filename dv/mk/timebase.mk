# Timebase unit testbench: directed cases and random streams on named seeds.
TB_BUILD  := $(BUILD)/timebase
TB_RTL    := rtl/pkg/gs_pkg.sv rtl/if/gs_dev_if.sv rtl/if/gs_timer_if.sv rtl/common/gs_tmr_reg.sv \
             rtl/common/gs_sync.sv $(shell cat rtl/timebase/timebase.f)
TB_BENCH  := dv/tb/timebase/tb_timebase.vlt dv/tb/timebase/tb_timebase.sv
TB_VFLAGS := --x-assign unique --x-initial unique --timescale 1ns/1ps
TB_CASES  := regs:timebase-regs queue_full_empty:queue-full-empty flags:late-overflow-flags \
             step_skip:step-skip step_match:step-at-match step_arm_edge:step-arm-at-edge \
             step_clear:step-clear-beside-write back_to_back:back-to-back \
             pps_phase:pps-random-phase pps_phase:pps-phase-drift pps_aperture:pps-aperture-splits \
             sync_upset:sync-flop-flips pps_reset_high:pps-high-through-reset mtimecmp:mtimecmp-match \
             random_mixed:stream-mixed-a random_mixed:stream-mixed-b random_mixed:stream-mixed-c \
             random_push:stream-push-storm random_step:stream-step-storm \
             upset_match:upset-around-match upset_step:upset-around-step

UNIT_TESTS += test-timebase

.PHONY: test-timebase lint-timebase

test-timebase: $(TB_BUILD)/sim
	@set -e; fails=0; for pair in $(TB_CASES); do \
	  test=$${pair%%:*}; name=$${pair##*:}; \
	  seed=$$(printf '%s' "$$name" | cksum | awk '{print $$1 % 2147483647}'); \
	  $(TB_BUILD)/sim +test=$$test +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed $(COVERAGE_RUNARGS) \
	    > $(TB_BUILD)/$$test-$$name.log 2>&1 || true; \
	  if grep -q '^PASS' $(TB_BUILD)/$$test-$$name.log; then echo "PASS $$test $$name"; \
	  else echo "FAIL $$test $$name"; tail -n 20 $(TB_BUILD)/$$test-$$name.log; fails=$$((fails + 1)); fi; \
	done; test $$fails -eq 0

$(TB_BUILD)/sim: $(TB_RTL) $(TB_BENCH) rtl/timebase/timebase.f
	@mkdir -p $(TB_BUILD)
	$(VSIM) $(TB_VFLAGS) --top-module tb_timebase -Mdir $(TB_BUILD)/obj -o sim $(TB_RTL) $(TB_BENCH) \
	  > $(TB_BUILD)/build.log 2>&1 || { cat $(TB_BUILD)/build.log; exit 1; }
	cp $(TB_BUILD)/obj/sim $@

lint-timebase:
	$(VERILATOR) --lint-only -Wall --timing --top-module tb_timebase rtl/lint/waivers.vlt $(TB_RTL) \
	  $(TB_BENCH)
	$(SLANG) --top tb_timebase $(TB_RTL) dv/tb/timebase/tb_timebase.sv \
	  --error-limit=20 -Wextra
