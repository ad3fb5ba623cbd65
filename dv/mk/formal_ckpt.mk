# Checkpoint proofs: the restore length, journal upsets, and the timebase cone
# at the top level. The early_request task and the cone check of the planted
# copy must fail.
CKPT_FORMAL := $(BUILD)/formal/ckpt_planted
# The single-bit task takes longest, so it is started first
CKPT_TASKS  := single double cover_double cover_single prove decoder early_request

.PHONY: test-formal-ckpt test-formal-ckpt-planted
formal: test-formal-ckpt

test-formal-ckpt:
	mkdir -p $(CKPT_FORMAL)
	sby -f -j $(JOBS) --prefix $(BUILD)/formal/ckpt dv/formal/ckpt/gs_checkpoint.sby $(CKPT_TASKS)
	CONE_FILES=rtl/gs_subsystem.f yosys -q -l $(BUILD)/formal/ckpt_cone.log -c dv/formal/ckpt/rollback_cone.tcl
	sed '/gs_timebase u_timebase (/,/);/ s/\.rst_ni   (rst_ni),/.rst_ni   (rst_ni \&\& !u_core.ckpt.rollback),/' \
	    rtl/top/gs_subsystem.sv > $(CKPT_FORMAL)/gs_subsystem.sv
	grep -q 'rst_ni && !u_core.ckpt.rollback' $(CKPT_FORMAL)/gs_subsystem.sv
	sed 's#^rtl/top/gs_subsystem.sv$$#$(CKPT_FORMAL)/gs_subsystem.sv#' rtl/gs_subsystem.f > $(CKPT_FORMAL)/gs_subsystem.f
	grep -q '^$(CKPT_FORMAL)/gs_subsystem.sv$$' $(CKPT_FORMAL)/gs_subsystem.f
	! CONE_FILES=$(CKPT_FORMAL)/gs_subsystem.f yosys -q -l $(CKPT_FORMAL)/cone.log \
	    -c dv/formal/ckpt/rollback_cone.tcl > /dev/null 2>&1
	grep -q 'Assertion failed: selection is not empty: @cone t:\$$dff' $(CKPT_FORMAL)/cone.log
	@echo "test-formal-ckpt: restore and journal upsets proved, covers reached, timebase cone clean, planted rollback path found"

# Each row of planted.tsv is a deliberate test bug: one line of a copy of
# gs_checkpoint.sv is replaced, and the bounded run of its task, with every
# other assertion removed, must report the named assertion as failed.
test-formal-ckpt-planted:
	@set -e; tail -n +2 dv/formal/ckpt/planted.tsv | while IFS=$$'\t' read -r copy task assertion old new; do \
	  folder=$(CKPT_FORMAL)/$$copy; rm -rf $$folder; mkdir -p $$folder; \
	  [ "$$(grep -cF -- "$$old" rtl/ckpt/gs_checkpoint.sv)" = 1 ] || { echo "FAIL $$copy: line not found once"; exit 1; }; \
	  OLD="$$old" NEW="$$new" perl -pe 's/\Q$$ENV{OLD}\E/$$ENV{NEW}/' rtl/ckpt/gs_checkpoint.sv > $$folder/gs_checkpoint.sv; \
	  [ "$$(grep -cF -- "$$new" $$folder/gs_checkpoint.sv)" = 1 ] || { echo "FAIL $$copy: line not replaced"; exit 1; }; \
	  grep -Eq "\b$$assertion :( |$$)" dv/formal/ckpt/gs_checkpoint_fv.sv || { echo "FAIL $$copy: no assertion $$assertion"; exit 1; }; \
	  sed -e "s#^rtl/ckpt/gs_checkpoint.sv\$$#$(CURDIR)/$$folder/gs_checkpoint.sv#" -e "s#PLANTED_ASSERTION#$$assertion#" \
	    dv/formal/ckpt/gs_checkpoint.sby > $$folder/planted.sby; \
	  sby -f --prefix $$folder/run $$folder/planted.sby $$task > $$folder/sby.log \
	    || { echo "FAIL $$copy: $$task did not fail"; exit 1; }; \
	  grep -Eq "Assert failed in gs_checkpoint_fv: (g_[a-z]+\.)?$$assertion( |$$)" $$folder/sby.log \
	    || { echo "FAIL $$copy: $$assertion did not fail"; exit 1; }; \
	  echo "$$copy: $$assertion failed"; \
	done
	@echo "test-formal-ckpt-planted: every planted copy caught by its assertion"
