# SymbiYosys proofs of the TCM port owners and of the TCM wrapper. The
# expect-fail tasks of each .sby must fail, which sby reports as a pass of
# that task.
FORMAL_TCM_DIR     := $(BUILD)/formal/tcm
FORMAL_TCM_PLANTED := $(abspath $(FORMAL_TCM_DIR))/planted

.PHONY: test-formal-tcm
formal: test-formal-tcm

# The stale_write_back tasks run copies of the DTCM owner and of the scrubber
# lane with the write-back drop removed, deliberate test bugs. Each task keeps
# only its write-back assertion, and its log must name that assertion.
test-formal-tcm:
	mkdir -p $(FORMAL_TCM_PLANTED)
	sed 's/assign scrub_blocked = /assign scrub_blocked = 0 \&\& /' rtl/lsu/gs_lsu_dtcm.sv \
	    > $(FORMAL_TCM_PLANTED)/gs_lsu_dtcm.sv
	[ "$$(grep -c 'assign scrub_blocked = 0 && ' $(FORMAL_TCM_PLANTED)/gs_lsu_dtcm.sv)" = 1 ]
	sed 's/assign window_write_hit = /assign window_write_hit = 0 \&\& /' rtl/scrub/gs_scrub_lane.sv \
	    > $(FORMAL_TCM_PLANTED)/gs_scrub_lane.sv
	[ "$$(grep -c 'assign window_write_hit = 0 && ' $(FORMAL_TCM_PLANTED)/gs_scrub_lane.sv)" = 1 ]
	FORMAL_TCM_PLANTED=$(FORMAL_TCM_PLANTED) \
	    sby -f --prefix $(FORMAL_TCM_DIR)/dtcm dv/formal/tcm/gs_tcm_dtcm.sby
	grep -q 'Assert failed in gs_tcm_dtcm_fv: write_back_after_write$$' \
	    $(FORMAL_TCM_DIR)/dtcm_stale_write_back/logfile.txt
	FORMAL_TCM_PLANTED=$(FORMAL_TCM_PLANTED) \
	    sby -f --prefix $(FORMAL_TCM_DIR)/itcm dv/formal/tcm/gs_tcm_itcm.sby
	grep -q 'Assert failed in gs_tcm_itcm_fv: write_back_after_window_write$$' \
	    $(FORMAL_TCM_DIR)/itcm_stale_write_back/logfile.txt
	sby -f --prefix $(FORMAL_TCM_DIR)/wrapper dv/formal/tcm/gs_tcm.sby
