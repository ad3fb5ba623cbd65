# Checkpoint bank double-bit error to fatal_o, walker read beside an overwrite report
# top.mk is read after this file, so the harness paths are spelled out here.
CKPT_FATAL_HARNESS := $(BUILD)/harness/obj/gs_harness
CKPT_FATAL_ELF     := $(BUILD)/harness/programs/ckpt_fatal.elf

.PHONY: test-top-ckpt-fatal-bound

$(CKPT_FATAL_ELF): dv/tests/cases/ckpt_fatal/ckpt_fatal.S
	@mkdir -p $(@D)
	$(RV_PREFIX)gcc -march=rv32imc_zicsr -mabi=ilp32 -nostdlib -Wl,-N -Wl,--no-warn-rwx-segments \
	    -Ttext=0x10000000 -o $@ $<

test-top-ckpt-fatal-bound: $(CKPT_FATAL_HARNESS) $(CKPT_FATAL_ELF)
	python3 dv/scripts/top_tests.py ckpt-fatal-bound --harness $(CKPT_FATAL_HARNESS) --elf $(CKPT_FATAL_ELF) \
	    --out $(BUILD)/harness/runs/ckpt_fatal_bound --seed ckpt-fatal-bound

TOP_TESTS += test-top-ckpt-fatal-bound
