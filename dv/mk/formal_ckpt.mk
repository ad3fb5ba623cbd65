# Checkpoint proofs: the restore length, and the timebase cone at the top level.
# The early_request task and the cone check of the planted copy must fail.
CKPT_FORMAL := $(BUILD)/formal/ckpt_planted

.PHONY: test-formal-ckpt
formal: test-formal-ckpt

test-formal-ckpt:
	mkdir -p $(CKPT_FORMAL)
	sby -f --prefix $(BUILD)/formal/ckpt dv/formal/ckpt/gs_checkpoint.sby
	CONE_FILES=rtl/gs_subsystem.f yosys -q -l $(BUILD)/formal/ckpt_cone.log -c dv/formal/ckpt/rollback_cone.tcl
	sed '/gs_timebase u_timebase (/,/);/ s/\.rst_ni   (rst_ni),/.rst_ni   (rst_ni \&\& !u_core.ckpt.rollback),/' \
	    rtl/top/gs_subsystem.sv > $(CKPT_FORMAL)/gs_subsystem.sv
	grep -q 'rst_ni && !u_core.ckpt.rollback' $(CKPT_FORMAL)/gs_subsystem.sv
	sed 's#^rtl/top/gs_subsystem.sv$$#$(CKPT_FORMAL)/gs_subsystem.sv#' rtl/gs_subsystem.f > $(CKPT_FORMAL)/gs_subsystem.f
	grep -q '^$(CKPT_FORMAL)/gs_subsystem.sv$$' $(CKPT_FORMAL)/gs_subsystem.f
	! CONE_FILES=$(CKPT_FORMAL)/gs_subsystem.f yosys -q -l $(CKPT_FORMAL)/cone.log \
	    -c dv/formal/ckpt/rollback_cone.tcl > /dev/null 2>&1
	grep -q 'Assertion failed: selection is not empty: @cone t:\$$dff' $(CKPT_FORMAL)/cone.log
	@echo "test-formal-ckpt: restore proved, timebase cone clean, planted rollback path found"
