# SymbiYosys proofs. The double_upset task must fail: it shows the property can.
FORMAL_DIR := $(BUILD)/formal

.PHONY: formal test-formal-tmr
formal: test-formal-tmr

test-formal-tmr:
	mkdir -p $(FORMAL_DIR)
	sby -f --prefix $(FORMAL_DIR)/tmr dv/formal/tmr/gs_tmr_reg.sby

UNIT_TESTS += test-formal-tmr
