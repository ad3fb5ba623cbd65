# Load-store unit testbench: directed sequences and random streams on named seeds.
LSU_BUILD    := $(BUILD)/lsu
LSU_RTL      := rtl/pkg/gs_pkg.sv rtl/if/*.sv rtl/common/gs_tmr_reg.sv rtl/common/gs_secded_enc.sv \
                rtl/common/gs_secded_dec.sv rtl/core/gs_pmp.sv rtl/core/gs_pipe_ctrl.sv \
                $(shell cat rtl/lsu/lsu.f)
LSU_TB       := dv/tb/lsu/tb_gs_lsu.vlt dv/tb/lsu/tb_gs_lsu.sv
LSU_VFLAGS   := --x-assign unique --x-initial unique
LSU_DIRECTED := store_load device axi_store_load uncorr_device ctrl_reset quiesce_reset rollback_device irq_device rmw_poison \
                read_meets_drain fence_load \
                dtcm_fix window_write window_held replica_upsets reset_response slot_report
LSU_RANDOM   := random_calm:lsu-calm-stream random_busy:store-burst random_busy:device-backpressure \
                random_upset:upset-rollback random_upset:slow-slave random_upset:held-load-correction \
                random_upset:drain-under-upsets random_upset:scrub-and-fix

LSU_REPORT_SEEDS := report-mix report-flood

UNIT_TESTS += test-lsu

.PHONY: test-lsu lint-lsu

test-lsu: $(LSU_BUILD)/sim $(LSU_BUILD)/report/sim
	@set -e; for test in $(LSU_DIRECTED); do \
	  seed=$$(printf '%s' "$$test" | cksum | awk '{print $$1 % 2147483647}'); \
	  $(LSU_BUILD)/sim +test=$$test +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed $(COVERAGE_RUNARGS) \
	    | tee $(LSU_BUILD)/$$test.log; \
	  grep -q '^PASS' $(LSU_BUILD)/$$test.log; \
	done
	@set -e; for pair in $(LSU_RANDOM); do \
	  test=$${pair%%:*}; name=$${pair##*:}; \
	  seed=$$(printf '%s' "$$name" | cksum | awk '{print $$1 % 2147483647}'); \
	  $(LSU_BUILD)/sim +test=$$test +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed $(COVERAGE_RUNARGS) \
	    | tee $(LSU_BUILD)/$$test-$$name.log; \
	  grep -q '^PASS' $(LSU_BUILD)/$$test-$$name.log; \
	done
	@set -e; for name in $(LSU_REPORT_SEEDS); do \
	  $(LSU_BUILD)/report/sim +seed=$$name $(COVERAGE_RUNARGS) | tee $(LSU_BUILD)/report-$$name.log; \
	  grep -q '^PASS' $(LSU_BUILD)/report-$$name.log; \
	done

$(LSU_BUILD)/report/sim: rtl/lsu/gs_lsu_report.sv rtl/common/gs_tmr_reg.sv rtl/pkg/gs_pkg.sv dv/tb/lsu/tb_gs_lsu_report.sv
	@mkdir -p $(LSU_BUILD)/report
	$(VSIM) --top-module tb_gs_lsu_report -Mdir $(LSU_BUILD)/report/obj -o sim rtl/pkg/gs_pkg.sv \
	  rtl/common/gs_tmr_reg.sv rtl/lsu/gs_lsu_report.sv dv/tb/lsu/tb_gs_lsu_report.sv \
	  > $(LSU_BUILD)/report/build.log 2>&1 || { cat $(LSU_BUILD)/report/build.log; exit 1; }
	cp $(LSU_BUILD)/report/obj/sim $@

$(LSU_BUILD)/sim: $(LSU_RTL) $(LSU_TB) rtl/lsu/lsu.f
	@mkdir -p $(LSU_BUILD)
	$(VSIM) $(LSU_VFLAGS) --top-module tb_gs_lsu -Mdir $(LSU_BUILD)/obj -o sim $(LSU_RTL) $(LSU_TB) \
	  > $(LSU_BUILD)/build.log 2>&1 || { cat $(LSU_BUILD)/build.log; exit 1; }
	cp $(LSU_BUILD)/obj/sim $@

lint-lsu:
	$(VERILATOR) --lint-only -Wall --timing --top-module tb_gs_lsu rtl/lint/waivers.vlt $(LSU_RTL) $(LSU_TB)
