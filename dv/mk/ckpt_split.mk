# Equivalence proof of the checkpoint unit split into gs_checkpoint and
# gs_checkpoint_interval, outside CI. The gold side is the unit as one module,
# taken from the commit before the split, so the repository needs its history.
# The proof no longer holds on the current RTL and the target fails: the unit
# has since gained the one-hot select registers of the journal and the restore
# copy, and the value field of an entry without a register write now follows
# the commit port, so its registers and journal words no longer match the gold.
CKPT_SPLIT_DIR  := $(BUILD)/formal/ckpt_split
CKPT_SPLIT_GOLD ?= 1326749

.PHONY: ckpt-split-equiv

ckpt-split-equiv:
	@mkdir -p $(CKPT_SPLIT_DIR)
	git show $(CKPT_SPLIT_GOLD):rtl/ckpt/gs_checkpoint.sv > $(CKPT_SPLIT_DIR)/gs_checkpoint_gold.sv
	CKPT_SPLIT_GOLD_FILE=$(CKPT_SPLIT_DIR)/gs_checkpoint_gold.sv \
	    $(YOSYS) -q -l $(CKPT_SPLIT_DIR)/equiv.log -c dv/formal/ckpt_split/equiv.tcl
	@grep -A1 'equiv cells in equiv' $(CKPT_SPLIT_DIR)/equiv.log
