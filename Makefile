# Goldsinny-TMR build and test entry points. Run from the repository root.
SHELL     := /bin/bash
BUILD     ?= build
export TMPDIR ?= /tmp

# Python packages of the tests live in the virtual environment that .ci/run makes
VENV      := $(CURDIR)/build/venv
ifneq ($(wildcard $(VENV)/bin/python3),)
export PATH := $(VENV)/bin:$(PATH)
endif

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
JOBS      ?= $(shell nproc)

RTL_F     := rtl/gs_subsystem.f
SIM_F     := rtl/gs_sim.f
COMMON_F  := rtl/gs_common.f
TOP       := gs_subsystem

# Verilator options shared by every simulation build
VSIM      := $(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -j $(JOBS) \
             -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM

# Each test fragment appends its targets to UNIT_TESTS or TOP_TESTS
UNIT_TESTS :=
TOP_TESTS  :=
LATE_TESTS :=
include $(sort $(wildcard dv/mk/*.mk))

.PHONY: all lint elab test unit-tests top-tests late-tests clean

all: lint elab test

lint:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt -f $(SIM_F)
	$(SLANG) --top $(TOP) -f $(SIM_F) --error-limit=20 -Wextra

elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# The mutation rows build and run on their own copies of the tree, so they
# run beside the serial unit and top-level tests instead of after them.
test:
	@$(MAKE) --no-print-directory late-tests & late=$$!; \
	status=0; $(MAKE) --no-print-directory unit-tests top-tests || status=1; \
	wait $$late || status=1; exit $$status

unit-tests: $(UNIT_TESTS)

late-tests: $(LATE_TESTS)

top-tests: $(TOP_TESTS)

clean:
	rm -rf $(BUILD)

# Synthesis and timing of the whole subsystem with the OpenROAD flow (ASAP7)
SYNTH_DIR := $(BUILD)/synth
.PHONY: synth
synth:
	mkdir -p $(SYNTH_DIR)
	cd $(SYNTH_DIR) && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	    REPO=$(CURDIR) NUM_CORES=$(JOBS) synth
	set -o pipefail; python3 syn/tmr_count.py $(SYNTH_DIR)/results/asap7/gs_subsystem/base/1_2_yosys.v \
	    $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib | tee $(SYNTH_DIR)/tmr_count.log
	cd $(SYNTH_DIR) && REPO=$(CURDIR) sta -no_init -exit $(CURDIR)/syn/sta.tcl > sta.log
	grep -E '^worst slack|^tns' $(SYNTH_DIR)/sta.log

include syn/pnr.mk
