# Window write after a fatal error, against store drains and the scrubber on one DTCM word
WINDOW_WRITE_ELF  = $(BUILD)/harness/programs/window_write.elf
WINDOW_WRITE_RUNS = $(BUILD)/harness/runs/window_write

.PHONY: test-top-window-write

$(WINDOW_WRITE_ELF): dv/tests/cases/window_write/window_write.S
	@mkdir -p $(@D)
	$(RV_PREFIX)gcc -march=rv32imc_zicsr -mabi=ilp32 -nostdlib -Wl,-N -Wl,--no-warn-rwx-segments \
	    -Ttext=0x10000000 -o $@ $<

test-top-window-write: $(HARNESS_BIN) $(WINDOW_WRITE_ELF)
	python3 dv/scripts/top_tests.py window-write --harness $(HARNESS_BIN) --elf $(WINDOW_WRITE_ELF) \
	    --out $(WINDOW_WRITE_RUNS) --jobs $(JOBS)
TOP_TESTS += test-top-window-write
