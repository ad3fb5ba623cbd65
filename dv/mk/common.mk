# Compiler cache for every Verilator build. Generated headers are always newer
# than the cache entries, so ccache must be told to ignore include file times.
export OBJCACHE          ?= $(shell command -v ccache)
export CCACHE_DIR        ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime

# Coverage-instrumented builds, made by make test
COVERAGE_VFLAGS := $(if $(COVERAGE),--coverage-line --coverage-user)
VSIM            += $(COVERAGE_VFLAGS)

# Unit tests of the shared pieces: voted register and SEC-DED code.
VUNIT := $(VERILATOR) --cc --exe --build --assert -Wall -Wno-fatal -j $(BENCH_JOBS) -O2 \
         -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM --x-initial unique --x-assign unique $(COVERAGE_VFLAGS)

.PHONY: test-tmr test-secded

test-tmr:
	@mkdir -p $(BUILD)/tmr
	$(VUNIT) --Mdir $(BUILD)/tmr --top-module tb_gs_tmr_reg dv/tb/tmr/public.vlt \
	  rtl/pkg/gs_pkg.sv rtl/common/gs_tmr_reg.sv rtl/common/gs_tmr_reg_checker.sv \
	  dv/tb/tmr/tb_gs_tmr_reg.sv $(call coverage_hook,tb_gs_tmr_reg) dv/tb/tmr/main.cpp -o Vtb_gs_tmr_reg
	$(BUILD)/tmr/Vtb_gs_tmr_reg +verilator+rand+reset+2

test-secded:
	@mkdir -p $(BUILD)/secded
	$(VUNIT) --Mdir $(BUILD)/secded --top-module tb_gs_secded \
	  rtl/pkg/gs_pkg.sv rtl/common/gs_secded_enc.sv rtl/common/gs_secded_dec.sv \
	  dv/tb/secded/tb_gs_secded.sv $(call coverage_hook,tb_gs_secded) dv/tb/secded/main.cpp -o Vtb_gs_secded
	$(BUILD)/secded/Vtb_gs_secded

UNIT_TESTS += test-tmr test-secded

# TOP-LEVEL CASE LISTS
# $(call top_cases,<program>,<run folder>,<seed>:<AXI latency range> ...,<harness options>,<check>)
# in a recipe, with $$run naming the run folder in the check. Recipes are
# expanded after every fragment is read, so fragments ahead of this one can call it.
define top_cases
@passed=0; failed=0; \
for case in $(3); do \
  IFS=: read -r seed low high <<< "$$case"; \
  run=$(2)/$$seed; \
  if dv/scripts/run_top_test.sh $(HARNESS_BIN) $(1) $$run \
      +seed=$$seed +axi_latency=$$low:$$high $(4) && \
    $(5); \
  then passed=$$((passed + 1)); else failed=$$((failed + 1)); echo "FAIL $$seed"; fi; \
done; \
echo "$@: $$passed passed, $$failed failed"; \
[ $$failed -eq 0 ]
endef

# MUTATION TABLE
# Every row runs on a copy of the tree against its unit test, in a build
# without coverage.
MUTANT_PARALLEL := $(shell echo $$(( $(JOBS) > 3 ? $(JOBS) * 3 / 4 : $(JOBS) )))

# A row's wall-clock limit covers its bench build on a loaded machine
MUTANT_TIMEOUT  := 1200

# Benches with the longest rows first
MUTANT_FIRST    := test-frontend test-safety test-lsu test-decode test-scrubber test-timebase \
                   test-execute test-writeback test-checkpoint

mutants:
	python3 dv/mutants/run.py --parallel $(MUTANT_PARALLEL) --jobs 2 --timeout $(MUTANT_TIMEOUT) --work $(BUILD)/mutants \
	  --first $(MUTANT_FIRST)
