# Window accesses against the commits and store drains of the core around a fatal error
WINDOW_RACE_BUILD    = $(BUILD)/harness/programs/window_race
WINDOW_RACE_SOURCE   = dv/tests/cases/window_race/window_race.S
WINDOW_RACE_PATTERNS = full part sparse device sleep still silent
WINDOW_NAP_PATTERNS  = nap nap_wake nap_wake_early nap_trap nap_trap_late
WINDOW_RACE_ELFS     = $(foreach pattern,$(WINDOW_RACE_PATTERNS),$(WINDOW_RACE_BUILD)/$(pattern).elf)
WINDOW_RACE_RUNS     = $(BUILD)/harness/runs/window_race
WINDOW_NAP_ELFS      = $(foreach pattern,$(WINDOW_NAP_PATTERNS),$(WINDOW_RACE_BUILD)/$(pattern).elf)

# The sleep program is woken 300 cycles after it asks for the line, the still one
# never, and the silent one first writes an AXI address that the harness never answers.
# The nap programs ask for the line fourteen instructions ahead of their wfi, and
# the harness raises it WAKE_DELAY cycles after the AXI write of the request: with
# 8 before the wfi reaches W, with 18 once it waits there, or never.
WINDOW_RACE_DEFINES_full   = -DFULL
WINDOW_RACE_DEFINES_part   = -DPART
WINDOW_RACE_DEFINES_sparse = -DSPARSE
WINDOW_RACE_DEFINES_device = -DDEVICE
WINDOW_RACE_DEFINES_sleep  = -DSLEEP -DWAKE_DELAY=300
WINDOW_RACE_DEFINES_still  = -DSLEEP -DWAKE_DELAY=0xFFFFFF
WINDOW_RACE_DEFINES_silent = -DFULL -DSILENT
WINDOW_RACE_DEFINES_nap      = -DNAP -DWAKE_DELAY=0xFFFFFF
WINDOW_RACE_DEFINES_nap_wake = -DNAP -DWAKE_DELAY=18
WINDOW_RACE_DEFINES_nap_wake_early = -DNAP -DWAKE_DELAY=8
WINDOW_RACE_DEFINES_nap_trap = -DNAP -DWAKE_DELAY=8 -DTRAP
WINDOW_RACE_DEFINES_nap_trap_late = -DNAP -DWAKE_DELAY=18 -DTRAP

.PHONY: test-top-window-race test-top-window-nap

$(WINDOW_RACE_BUILD)/%.elf: $(WINDOW_RACE_SOURCE) dv/mk/window_race.mk
	@mkdir -p $(@D)
	$(RV_PREFIX)gcc -march=rv32imc_zicsr -mabi=ilp32 -nostdlib -Wl,-N -Wl,--no-warn-rwx-segments \
	    -Ttext=0x10000000 $(WINDOW_RACE_DEFINES_$*) -o $@ $<

test-top-window-race: $(HARNESS_BIN) $(WINDOW_RACE_ELFS) $(BUILD)/harness/programs/window_write.elf
	python3 dv/scripts/top_tests.py window-race --harness $(HARNESS_BIN) --out $(WINDOW_RACE_RUNS) --jobs $(JOBS) \
	    --window-write-elf $(BUILD)/harness/programs/window_write.elf \
	    $(foreach pattern,$(WINDOW_RACE_PATTERNS),$(pattern)=$(WINDOW_RACE_BUILD)/$(pattern).elf)
TOP_TESTS += test-top-window-race

test-top-window-nap: $(HARNESS_BIN) $(WINDOW_NAP_ELFS) $(BUILD)/harness/programs/window_write.elf
	python3 dv/scripts/top_tests.py window-race --cases nap --harness $(HARNESS_BIN) --out $(BUILD)/harness/runs/window_nap \
	    --jobs $(JOBS) --window-write-elf $(BUILD)/harness/programs/window_write.elf \
	    $(foreach pattern,$(WINDOW_NAP_PATTERNS),$(pattern)=$(WINDOW_RACE_BUILD)/$(pattern).elf)
TOP_TESTS += test-top-window-nap
