# Window accesses against the commits and store drains of the core around a fatal error
WINDOW_RACE_BUILD    = $(BUILD)/harness/programs/window_race
WINDOW_RACE_SOURCE   = dv/tests/cases/window_race/window_race.S
WINDOW_RACE_PATTERNS = full part sparse device sleep still silent
WINDOW_RACE_ELFS     = $(foreach pattern,$(WINDOW_RACE_PATTERNS),$(WINDOW_RACE_BUILD)/$(pattern).elf)
WINDOW_RACE_RUNS     = $(BUILD)/harness/runs/window_race

# The sleep program is woken 300 cycles after it asks for the line, the still one
# never, and the silent one first writes an AXI address that the harness never answers
WINDOW_RACE_DEFINES_full   = -DFULL
WINDOW_RACE_DEFINES_part   = -DPART
WINDOW_RACE_DEFINES_sparse = -DSPARSE
WINDOW_RACE_DEFINES_device = -DDEVICE
WINDOW_RACE_DEFINES_sleep  = -DSLEEP -DWAKE_DELAY=300
WINDOW_RACE_DEFINES_still  = -DSLEEP -DWAKE_DELAY=0xFFFFFF
WINDOW_RACE_DEFINES_silent = -DFULL -DSILENT

.PHONY: test-top-window-race

$(WINDOW_RACE_BUILD)/%.elf: $(WINDOW_RACE_SOURCE)
	@mkdir -p $(@D)
	$(RV_PREFIX)gcc -march=rv32imc_zicsr -mabi=ilp32 -nostdlib -Wl,-N -Wl,--no-warn-rwx-segments \
	    -Ttext=0x10000000 $(WINDOW_RACE_DEFINES_$*) -o $@ $<

test-top-window-race: $(HARNESS_BIN) $(WINDOW_RACE_ELFS) $(BUILD)/harness/programs/window_write.elf
	python3 dv/scripts/top_tests.py window-race --harness $(HARNESS_BIN) --out $(WINDOW_RACE_RUNS) --jobs $(JOBS) \
	    --window-write-elf $(BUILD)/harness/programs/window_write.elf \
	    $(foreach pattern,$(WINDOW_RACE_PATTERNS),$(pattern)=$(WINDOW_RACE_BUILD)/$(pattern).elf)
TOP_TESTS += test-top-window-race
