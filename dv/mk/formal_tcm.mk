# SymbiYosys proofs of the TCM port owners and of the TCM wrapper. The
# expect-fail tasks of each .sby must fail, which sby reports as a pass of
# that task.
FORMAL_TCM_DIR := $(BUILD)/formal/tcm

.PHONY: test-formal-tcm
formal: test-formal-tcm

test-formal-tcm:
	mkdir -p $(FORMAL_TCM_DIR)
	sby -f --prefix $(FORMAL_TCM_DIR)/dtcm dv/formal/tcm/gs_tcm_dtcm.sby
	sby -f --prefix $(FORMAL_TCM_DIR)/itcm dv/formal/tcm/gs_tcm_itcm.sby
	sby -f --prefix $(FORMAL_TCM_DIR)/wrapper dv/formal/tcm/gs_tcm.sby
