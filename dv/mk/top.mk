# Top-level harness on Verilator, Spike comparison and upset runs
HARNESS_BUILD   := $(BUILD)/harness
HARNESS_SRCS    := $(wildcard dv/harness/*.cpp dv/harness/*.h)
HARNESS_CPP     := $(wildcard dv/harness/*.cpp)
HARNESS_MON     := dv/monitors/gs_commit_monitor.sv dv/monitors/gs_port_monitor.sv dv/monitors/gs_timetag_monitor.sv \
                   dv/monitors/gs_scrub_monitor.sv dv/monitors/gs_tcm_monitor.sv \
                   rtl/common/gs_tmr_reg_checker.sv dv/monitors/gs_tmr_checker.vlt
HARNESS_BIN     := $(HARNESS_BUILD)/obj/gs_harness
HARNESS_RUNS    := $(HARNESS_BUILD)/runs
HARNESS_LATENCY ?= 0:6

HARNESS_RTL     := rtl/lint/waivers.vlt -f $(SIM_F)
HARNESS_DEPS    := $(shell find rtl -name '*.sv' -o -name '*.f' -o -name '*.vlt')

# Random initial state and assertions on, no host-specific code generation.
# The level goes in OPT_FAST and OPT_GLOBAL, not CFLAGS, so the code that runs
# once at start-up (__Slow files, 40% of the C++) keeps the compiler's -O0.
HARNESS_VFLAGS  := --cc --exe --build -j $(JOBS) -O2 --x-initial unique --x-assign unique --assert \
                   -Wno-fatal -Wno-lint -Wno-style --top-module $(TOP) \
                   -CFLAGS "-std=c++17 -I$(CURDIR)/dv/harness" -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2" \
                   $(COVERAGE_VFLAGS)

SMOKE_ELF       := $(HARNESS_BUILD)/programs/smoke.elf
ISA_ELFS         = $(sort $(wildcard $(BUILD)/programs/isa_*.elf))
RUN_TOP_TEST    := dv/scripts/run_top_test.sh
export SPIKE_BUILD := $(HARNESS_BUILD)/spike

# Campaign PPS train: the programs arm their phase steps on it, and its first
# pulse after main starts in every program lies clear of the arming writes.
CAMPAIGN_PPS    := 2500:1000
UPSET_CAMPAIGN_RUNS    ?= 20000
ROLLBACK_CAMPAIGN_RUNS ?= 2001

ROLLBACK_ELF    := $(HARNESS_BUILD)/programs/rollback.elf
ROLLBACK_IRQ_ELF := $(HARNESS_BUILD)/programs/rollback_irq.elf

.PHONY: harness test-top-smoke test-top-isa test-top-reset test-top-upset-slice campaign-upsets
.PHONY: test-top-rollback campaign-rollback measure-ckpt-stalls

harness: $(HARNESS_BIN)

$(HARNESS_BIN): $(HARNESS_SRCS) $(HARNESS_MON) dv/harness/public.vlt $(HARNESS_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(HARNESS_VFLAGS) -Mdir $(@D) -o gs_harness \
	    $(HARNESS_RTL) dv/harness/public.vlt $(HARNESS_MON) $(call coverage_hook,$(TOP)) $(HARNESS_CPP) > $(@D)/build.log 2>&1 || \
	    { grep -m 20 -E '%Error|error:' $(@D)/build.log; exit 1; }

# The Spike runner builds its device plugin and device tree on first use. A
# smoke run here builds them once, before the top-level tests, because runs in
# parallel would each write them.
SPIKE_PLUGIN    := $(SPIKE_BUILD)/libgs_spike_devices.so

$(SPIKE_PLUGIN): $(SMOKE_ELF) $(wildcard dv/spike/*) dv/harness/gs_test_devices.cpp dv/harness/gs_test_devices.h
	dv/spike/run_spike.sh $(SMOKE_ELF) $(SPIKE_BUILD)/smoke
	touch $@

$(SMOKE_ELF): dv/tests/cases/smoke/smoke.S
	@mkdir -p $(@D)
	$(RV_PREFIX)gcc -march=rv32imc_zicsr -mabi=ilp32 -nostdlib -Wl,-N -Wl,--no-warn-rwx-segments \
	    -Ttext=0x10000000 -o $@ $<

$(ROLLBACK_ELF) $(ROLLBACK_IRQ_ELF): $(HARNESS_BUILD)/programs/%.elf: dv/tests/cases/rollback/%.S
	@mkdir -p $(@D)
	$(RV_PREFIX)gcc -march=rv32imc_zicsr -mabi=ilp32 -nostdlib -Wl,-N -Wl,--no-warn-rwx-segments \
	    -Ttext=0x10000000 -o $@ $<

test-top-smoke: $(HARNESS_BIN) $(SMOKE_ELF)
	$(RUN_TOP_TEST) $(HARNESS_BIN) $(SMOKE_ELF) $(HARNESS_RUNS)/smoke \
	    +seed=smoke +axi_latency=$(HARNESS_LATENCY) +max_cycles=20000

test-top-isa: $(HARNESS_BIN) programs
	@mkdir -p $(HARNESS_RUNS) && rm -f $(foreach elf,$(ISA_ELFS),$(HARNESS_RUNS)/$(notdir $(elf:.elf=.out)))
	@printf '%s\n' $(ISA_ELFS) | xargs -P $(JOBS) -I{} sh -c 'name=$$(basename {} .elf); \
	  $(RUN_TOP_TEST) $(HARNESS_BIN) {} $(HARNESS_RUNS)/$$name +seed=$$name +axi_latency=$(HARNESS_LATENCY) \
	    +max_cycles=500000 > $(HARNESS_RUNS)/$$name.out 2>&1' || true
	@passed=0; failed=0; \
	for elf in $(ISA_ELFS); do \
	  name=$$(basename $$elf .elf); sed 's/^/    /' $(HARNESS_RUNS)/$$name.out 2> /dev/null; \
	  if [ "$$(tail -n 1 $(HARNESS_RUNS)/$$name.out 2> /dev/null)" = "PASS $$name" ]; \
	  then passed=$$((passed + 1)); else failed=$$((failed + 1)); echo "FAIL $$name"; fi; \
	done; \
	[ $$((passed + failed)) -gt 0 ] || { echo "FAIL no ISA program in $(BUILD)/programs"; failed=1; }; \
	echo "test-top-isa: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

test-top-reset: $(HARNESS_BIN) $(SMOKE_ELF)
	python3 dv/scripts/top_tests.py reset --harness $(HARNESS_BIN) --elf $(SMOKE_ELF) \
	    --out $(HARNESS_RUNS)/reset --latency $(HARNESS_LATENCY)

test-top-upset-slice: $(HARNESS_BIN) $(MODEL_BIN) $(SMOKE_ELF) programs
	python3 dv/scripts/top_tests.py campaign-upsets --harness $(HARNESS_BIN) --model $(MODEL_BIN) \
	    --out $(HARNESS_RUNS)/upset_slice --seed upset-slice --runs 60 --corner-cases --corner-program ctrl_loop --jobs $(JOBS) \
	    --program smoke=$(SMOKE_ELF) --program isa_irq=$(BUILD)/programs/isa_irq.elf \
	    --program ctrl_loop=$(BUILD)/programs/ctrl_loop.elf

# Outside TOP_TESTS: the acceptance run for single-replica upsets
campaign-upsets: $(HARNESS_BIN) $(MODEL_BIN) programs
	python3 dv/scripts/top_tests.py campaign-upsets --harness $(HARNESS_BIN) --model $(MODEL_BIN) \
	    --out $(HARNESS_RUNS)/campaign --seed upset-campaign --runs $(UPSET_CAMPAIGN_RUNS) --corner-cases --corner-program ctrl_loop --jobs $(JOBS) \
	    --target 0.999 --apb-dump --pps $(CAMPAIGN_PPS) \
	    --program dct=$(BUILD)/programs/dct.elf \
	    --program ctrl_loop=$(BUILD)/programs/ctrl_loop.elf \
	    --program dev_exerciser=$(BUILD)/programs/dev_exerciser.elf

test-top-rollback: $(HARNESS_BIN) $(MODEL_BIN) $(ROLLBACK_ELF) $(ROLLBACK_IRQ_ELF) $(BUILD)/programs/ctrl_loop.elf
	python3 dv/scripts/top_tests.py rollback --harness $(HARNESS_BIN) --elf $(ROLLBACK_ELF) \
	    --irq-elf $(ROLLBACK_IRQ_ELF) --ctrl-loop-elf $(BUILD)/programs/ctrl_loop.elf --pps $(CAMPAIGN_PPS) \
	    --model $(MODEL_BIN) --nm $(RV_PREFIX)nm --out $(HARNESS_RUNS)/rollback

# Outside TOP_TESTS: the acceptance run for double-bit errors
campaign-rollback: $(HARNESS_BIN) $(MODEL_BIN) programs
	python3 dv/scripts/top_tests.py campaign-rollback --harness $(HARNESS_BIN) --model $(MODEL_BIN) \
	    --out $(HARNESS_RUNS)/campaign_rollback --seed rollback-reads --runs $(ROLLBACK_CAMPAIGN_RUNS) --jobs 4 --target 0.995 --apb-dump \
	    --pps $(CAMPAIGN_PPS) \
	    --program dct=$(BUILD)/programs/dct.elf \
	    --program ctrl_loop=$(BUILD)/programs/ctrl_loop.elf \
	    --program dev_exerciser=$(BUILD)/programs/dev_exerciser.elf

measure-ckpt-stalls: $(HARNESS_BIN) programs
	python3 dv/scripts/top_tests.py ckpt-stalls --harness $(HARNESS_BIN) --elf $(BUILD)/programs/dct.elf \
	    --out $(HARNESS_RUNS)/ckpt_stalls --seed ckpt-stalls --target 0.04

TOP_TESTS += test-top-smoke test-top-isa test-top-reset test-top-upset-slice test-top-rollback
