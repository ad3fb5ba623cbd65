# Writeback, trap, CSR and PMP unit tests
WB_BUILD := $(BUILD)/writeback
WB_SRC   := rtl/pkg/gs_pkg.sv $(wildcard rtl/if/*.sv) rtl/common/gs_tmr_reg.sv \
            $(shell cat rtl/core/writeback.f)
WB_TESTS := tb_pmp tb_wb_irq tb_wb_commit

UNIT_TESTS += test-writeback

.PHONY: test-writeback

test-writeback: $(addprefix $(WB_BUILD)/,$(addsuffix .pass,$(WB_TESTS)))

$(WB_BUILD)/%.pass: dv/tb/writeback/%.sv $(WB_SRC)
	@mkdir -p $(WB_BUILD)/$*
	$(VSIM) --Mdir $(WB_BUILD)/$* --top-module $* -o V$* $(WB_SRC) $< > $(WB_BUILD)/$*/build.log 2>&1 \
	  || { cat $(WB_BUILD)/$*/build.log; exit 1; }
	$(WB_BUILD)/$*/V$* $(COVERAGE_RUNARGS) | tee $(WB_BUILD)/$*/run.log
	grep -q '^PASS' $(WB_BUILD)/$*/run.log
	touch $@
