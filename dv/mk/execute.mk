# Unit tests of the execute stages: ALU, multiplier, divider and the stage as a whole.
EXECUTE_BUILD   := $(BUILD)/execute
EXECUTE_BENCHES := alu mul div execute
EXECUTE_RTL     := rtl/pkg/gs_pkg.sv rtl/if/*.sv rtl/common/gs_tmr_reg.sv rtl/common/gs_prefix_adder.sv \
                   rtl/common/gs_branch_select.sv rtl/common/gs_target_equal.sv rtl/core/gs_pipe_ctrl.sv \
                   $(shell cat rtl/core/execute.f)
EXECUTE_TB_PKG  := dv/tb/execute/upset.vlt dv/tb/execute/tb_execute_pkg.sv

# Every register starts from random values before reset
EXECUTE_VFLAGS  := --x-assign unique --x-initial unique
EXECUTE_RUNARGS := +verilator+rand+reset+2 +verilator+seed+$(shell printf 'execute' | cksum | cut -d' ' -f1)

UNIT_TESTS += test-execute

.PHONY: test-execute $(addprefix test-execute-,$(EXECUTE_BENCHES))

test-execute: $(addprefix test-execute-,$(EXECUTE_BENCHES))

$(addprefix test-execute-,$(EXECUTE_BENCHES)): test-execute-%:
	@mkdir -p $(EXECUTE_BUILD)/$*
	$(VSIM) $(EXECUTE_VFLAGS) --top-module tb_gs_$* -Mdir $(EXECUTE_BUILD)/$* -o sim \
	    $(EXECUTE_RTL) $(EXECUTE_TB_PKG) dv/tb/execute/tb_gs_$*.sv
	$(EXECUTE_BUILD)/$*/sim $(EXECUTE_RUNARGS) $(COVERAGE_RUNARGS)
