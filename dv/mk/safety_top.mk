# Scrubbing, resets and the safety manager at the top level
# top.mk is read after this file, so the harness paths are spelled out here.
SAFETY_HARNESS  = $(BUILD)/harness/obj/gs_harness
SAFETY_PROGS    := $(BUILD)/harness/programs
SAFETY_RUNS     = $(BUILD)/harness/runs
SAFETY_CASES    := dv/tests/cases/scrub
APB_LOAD_CASES  := dv/tests/cases/apb_load

RESET_TRAFFIC_ELF := $(SAFETY_PROGS)/reset_traffic.elf
APB_LOAD_ELF      := $(SAFETY_PROGS)/apb_load.elf

# The DCT and the control loop in turn, ROUNDS of each, about 37,000 cycles a round
SCRUB_MEASURE_ELF  := $(PROG_BUILD)/scrub_load_17.elf
SCRUB_CAMPAIGN_ELF := $(PROG_BUILD)/scrub_load_56.elf

.PHONY: test-top-apb-load test-top-scrub-slice test-top-safety-counts measure-scrub campaign-scrub

$(RESET_TRAFFIC_ELF): $(SAFETY_CASES)/reset_traffic.S
	@mkdir -p $(@D)
	$(RV_PREFIX)gcc -march=rv32imc_zicsr -mabi=ilp32 -nostdlib -Wl,-N -Wl,--no-warn-rwx-segments \
	    -Ttext=0x10000000 -o $@ $<

# Code at the top of the ITCM and a table in the DTCM, so the window loads both ends
$(APB_LOAD_ELF): $(APB_LOAD_CASES)/apb_load.S
	@mkdir -p $(@D)
	$(RV_PREFIX)gcc -march=rv32imc_zicsr -mabi=ilp32 -nostdlib -Wl,-N -Wl,--no-warn-rwx-segments \
	    -Ttext=0x10000000 -Wl,--section-start=.far=0x1000ff00 -Wl,--section-start=.table=0x2000c000 -o $@ $<

# The control loop handler is not aligned in its own source, and mtvec
# needs a 4-byte base, so every function is aligned here.
$(PROG_BUILD)/scrub_load_%.elf: $(SAFETY_CASES)/scrub_load.c $(wildcard dv/tests/cases/dct/*) \
    $(wildcard dv/tests/cases/ctrl_loop/*) $(DCT_INPUTS) $(PROG_COMMON) $(PROG_HEADERS) | programs-toolchain
	@mkdir -p $(@D)
	$(RV_CC) $(PROG_CFLAGS) -falign-functions=4 -DROUNDS=$* -I$(SAFETY_CASES) $(PROG_LDFLAGS) -o $@ \
	    $(PROG_COMMON) $<

# The reset test also runs the traffic program next to the smoke program
test-top-reset: $(RESET_TRAFFIC_ELF)

test-top-apb-load: $(SAFETY_HARNESS) $(APB_LOAD_ELF) $(SAFETY_PROGS)/smoke.elf
	python3 dv/scripts/top_tests.py apb-load --harness $(SAFETY_HARNESS) --elf $(APB_LOAD_ELF) \
	    --smoke $(BUILD)/harness/programs/smoke.elf --out $(SAFETY_RUNS)/apb_load

test-top-scrub-slice: $(SAFETY_HARNESS) programs
	python3 dv/scripts/top_tests.py scrub-walk --harness $(SAFETY_HARNESS) --elf $(PROG_BUILD)/dct.elf \
	    --out $(SAFETY_RUNS)/scrub_slice --seed scrub-slice --max-cycles 200000
	python3 dv/scripts/top_tests.py scrub-walk --harness $(SAFETY_HARNESS) --elf $(PROG_BUILD)/dct.elf \
	    --out $(SAFETY_RUNS)/scrub_slice_resets --seed scrub-slice-resets --max-cycles 400000 \
	    --controlled-resets 6 --reset-every 5000
	python3 dv/scripts/top_tests.py campaign-scrub --harness $(SAFETY_HARNESS) --elf $(PROG_BUILD)/dct.elf \
	    --out $(SAFETY_RUNS)/scrub_campaign_slice --seed scrub-campaign-slice --every 1000 \
	    --cycles 2000000 --max-cycles 200000 --ahead

test-top-safety-counts: $(SAFETY_HARNESS) $(SAFETY_PROGS)/smoke.elf
	python3 dv/scripts/top_tests.py safety-counts --harness $(SAFETY_HARNESS) --elf $(SAFETY_PROGS)/smoke.elf \
	    --out $(SAFETY_RUNS)/safety_counts --seed safety-counts

# Outside TOP_TESTS: the acceptance runs for scrubbing
# The DCT in scrub_load arms phase steps and times entries after them, so the
# runs need the campaigns' PPS train or its queues never drain.
measure-scrub: $(SAFETY_HARNESS) $(SCRUB_MEASURE_ELF)
	python3 dv/scripts/top_tests.py scrub-walk --harness $(SAFETY_HARNESS) --elf $(SCRUB_MEASURE_ELF) \
	    --out $(SAFETY_RUNS)/scrub_measure --seed scrub-measure --max-cycles 2500000 --full \
	    --controlled-resets 8 --reset-every 50000 --pps $(CAMPAIGN_PPS)

campaign-scrub: $(SAFETY_HARNESS) $(SCRUB_CAMPAIGN_ELF)
	python3 dv/scripts/top_tests.py campaign-scrub --harness $(SAFETY_HARNESS) --elf $(SCRUB_CAMPAIGN_ELF) \
	    --out $(SAFETY_RUNS)/scrub_campaign --seed scrub-campaign --every 1000 --cycles 2000000 \
	    --max-cycles 3000000 --pps $(CAMPAIGN_PPS)

TOP_TESTS += test-top-apb-load test-top-scrub-slice test-top-safety-counts
