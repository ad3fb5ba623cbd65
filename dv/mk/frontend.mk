FRONTEND_BUILD := $(BUILD)/frontend
# The bench is mostly testbench code, and gcc builds it at -O0 far faster,
# while the scenarios still run in seconds
FRONTEND_VFLAGS := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"

UNIT_TESTS += test-frontend

.PHONY: test-frontend
test-frontend:
	mkdir -p $(FRONTEND_BUILD)
	$(VSIM) $(FRONTEND_VFLAGS) --top-module tb_frontend --Mdir $(FRONTEND_BUILD)/obj -o Vtb_frontend dv/tb/frontend/tb_frontend.vlt \
	  +incdir+dv/tb/frontend -f $(COMMON_F) -f rtl/core/frontend.f rtl/core/gs_pmp.sv \
	  dv/tb/frontend/tb_frontend.sv > $(FRONTEND_BUILD)/build.log 2>&1 || (tail -40 $(FRONTEND_BUILD)/build.log; exit 1)
	$(FRONTEND_BUILD)/obj/Vtb_frontend $(COVERAGE_RUNARGS) | tee $(FRONTEND_BUILD)/run.log
	grep -q "TEST PASSED" $(FRONTEND_BUILD)/run.log
