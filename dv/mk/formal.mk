# SymbiYosys proofs. Every proof fragment adds its target to the
# prerequisites of formal. The double_upset task of the voted-register proof
# must fail, which shows that the property can.
FORMAL_DIR := $(BUILD)/formal

.PHONY: test-formal-tmr

formal: test-formal-tmr

test-formal-tmr:
	mkdir -p $(FORMAL_DIR)
	sby -f --prefix $(FORMAL_DIR)/tmr dv/formal/tmr/gs_tmr_reg.sby
