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

# Under make test the bench builds run side by side on the job server, so
# each Verilator build of a bench gets one job there
BENCH_JOBS ?= $(JOBS)

RTL_F     := rtl/gs_subsystem.f
SIM_F     := rtl/gs_sim.f
COMMON_F  := rtl/gs_common.f
TOP       := gs_subsystem

# Verilator options shared by every simulation build. The benches are mostly
# testbench code, which gcc builds at -O0 in half the time of the default -Os,
# while every bench still runs in seconds.
VSIM      := $(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -j $(BENCH_JOBS) \
             -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"

# Each test fragment appends its targets to UNIT_TESTS or TOP_TESTS, and
# each proof to the prerequisites of formal. A test in KNOWN_ISSUE_TESTS
# runs after the others and its failure is reported without failing make test.
UNIT_TESTS :=
TOP_TESTS  :=
KNOWN_ISSUE_TESTS :=
include $(sort $(wildcard dv/mk/*.mk))

.PHONY: all lint elab test unit-tests top-tests coverage formal mutants clean

all: lint elab test coverage formal mutants

lint:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt -f $(SIM_F)
	$(SLANG) --top $(TOP) -f $(SIM_F) --error-limit=20 -Wextra

elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# The unit and top-level tests share one job server. The harness and the
# programs are built first, the harness with its own JOBS compilers. Then the
# top-level tests start, the longest first, and the bench builds fill the
# slots they leave, with one compiler each. Every test runs to its end after
# a failure, so that the coverage data of the others is still written.
test:
	@rm -rf $(COVERAGE_DATA) && mkdir -p $(addprefix $(COVERAGE_DATA)/,$(COVERAGE_TESTS))
	@touch $(COVERAGE_DATA)/started
	@status=0; \
	$(MAKE) --no-print-directory --keep-going --output-sync=target -j $(JOBS) COVERAGE=1 BENCH_JOBS=1 \
	  test-streams \
	  || status=1; \
	for known in $(KNOWN_ISSUE_TESTS); do \
	  $(MAKE) --no-print-directory COVERAGE=1 $$known || echo "KNOWN ISSUE $$known failed, listed in the README"; \
	done; \
	if [ $$status -eq 0 ]; then touch $(COVERAGE_DATA)/finished; else echo "test: FAIL"; fi; exit $$status

# Top-level tests that take longest on two cores, longest first
TOP_FIRST := test-top-timetag-corner test-top-window-write test-top-upset-slice test-top-random \
             test-top-rollback test-top-device-return test-top-reset test-top-timetag-rollback test-top-load-use \
             test-top-directed test-top-timetag test-spec-reset

unit-tests: $(filter-out $(KNOWN_ISSUE_TESTS),$(UNIT_TESTS))

top-tests: $(filter-out $(KNOWN_ISSUE_TESTS),$(filter $(TOP_TESTS),$(TOP_FIRST)) $(TOP_TESTS))

.PHONY: test-streams
test-streams: $(HARNESS_BIN) $(MODEL_BIN) $(SPIKE_PLUGIN) programs random-programs .WAIT top-tests unit-tests

$(TOP_TESTS): | $(SPIKE_PLUGIN)

# Each test writes its coverage files into a folder of its own. A test that
# another one needs first keeps its own folder.
ifneq ($(COVERAGE),)
$(foreach test,$(COVERAGE_TESTS),$(eval $(test): COVERAGE_DIR := $(COVERAGE_DATA)/$(test)))
$(foreach test,$(COVERAGE_TESTS),$(eval $(test): export GS_COVERAGE_DIR := $(COVERAGE_DATA)/$(test)))
endif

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
