CORE_QUIET_BUILD := $(BUILD)/core_quiet
CORE_QUIET_VFLAGS := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"

UNIT_TESTS += test-core-quiet

.PHONY: test-core-quiet

# The error limit lets every offset report after the bound checker fires
test-core-quiet:
	@mkdir -p $(CORE_QUIET_BUILD)
	$(VSIM) $(CORE_QUIET_VFLAGS) --top-module tb_core_quiet --Mdir $(CORE_QUIET_BUILD)/obj -o Vtb_core_quiet \
	  -f rtl/gs_sim.f dv/tb/core/tb_core_quiet.sv > $(CORE_QUIET_BUILD)/build.log 2>&1 \
	  || (tail -40 $(CORE_QUIET_BUILD)/build.log; exit 1)
	$(CORE_QUIET_BUILD)/obj/Vtb_core_quiet +verilator+error+limit+1000 $(COVERAGE_RUNARGS) | tee $(CORE_QUIET_BUILD)/run.log
	grep -q "TEST PASSED" $(CORE_QUIET_BUILD)/run.log
