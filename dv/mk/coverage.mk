# Line, branch and cover-property coverage of the unit and top-level tests.
# make test runs every test in an instrumented build that writes its coverage
# files into a folder per test, and make coverage merges them.
COVERAGE_BUILD   := $(abspath $(BUILD))/coverage
COVERAGE_DATA    := $(COVERAGE_BUILD)/data
COVERAGE_MERGED  := $(COVERAGE_BUILD)/merged
COVERAGE_HOOKS   := $(abspath $(BUILD))/coverage-hooks
COVERAGE_WAIVERS := dv/coverage/waivers.txt
VCOVERAGE        ?= verilator_coverage

COVERAGE_TESTS    = $(UNIT_TESTS) $(TOP_TESTS)

# Tests that check logs of other tests and run no simulation of their own
COVERAGE_NO_SIM  := test-model-checks

# Run arguments of a bench built with --binary. The file is created before the
# run, so a run that ends without writing coverage leaves it empty.
COVERAGE_RUNARGS = $(if $(COVERAGE_DIR),+verilator+coverage+file+$$(mktemp --tmpdir=$(COVERAGE_DIR) --suffix=.dat run-XXXXXX))

# SAVE HOOK
# The harness and the voted-register and SEC-DED benches have a C++ main that
# never writes coverage. In a coverage build a module bound into their top
# writes it from a final block, under a fresh name, because the harness forks
# and several runs share one command line.
define coverage_hook_source
module gs_coverage_save;
  /*verilator coverage_off*/
  final $$c("if (const char* dir = std::getenv(\"GS_COVERAGE_DIR\")) {",
           " std::string path{std::string{dir} + \"/run-XXXXXX.dat\"};",
           " const int fd = mkstemps(&path[0], 4);",
           " if (fd < 0) VL_FATAL_MT(__FILE__, __LINE__, \"\", \"cannot create a coverage file\");",
           " close(fd);",
           " vlSymsp->_vm_contextp__->coveragep()->write(path); }");
endmodule

bind $(1) gs_coverage_save coverage_save ();
endef

coverage_hook = $(if $(COVERAGE),$(shell mkdir -p $(COVERAGE_HOOKS))$(file >$(COVERAGE_HOOKS)/$(1).sv,$(call coverage_hook_source,$(1)))$(COVERAGE_HOOKS)/$(1).sv)

# MERGE AND REPORT
# Every test must have left at least one coverage file and no empty one. The
# report fails below the target, on a point it cannot read, on a waiver that
# matches no source line, and on RTL edited after make test started.
coverage:
	@data=$(COVERAGE_DATA); merged=$(COVERAGE_MERGED); failed=""; \
	if [ ! -f $$data/started ]; then echo "coverage: FAIL no coverage data in $$data, run make test first"; exit 1; fi; \
	[ -f $$data/finished ] || { echo "FAIL make test did not finish cleanly"; failed="$$failed test"; }; \
	rm -rf $$merged && mkdir -p $$merged; \
	for target in $(filter-out $(COVERAGE_NO_SIM),$(COVERAGE_TESTS)); do \
	  dir=$$data/$$target; \
	  written=$$(find $$dir -name '*.dat' -size +0 2>/dev/null | wc -l); \
	  empty=$$(find $$dir -name '*.dat' -empty 2>/dev/null | wc -l); \
	  if [ $$written -eq 0 ] || [ $$empty -ne 0 ]; then \
	    echo "FAIL $$target: $$written coverage files, $$empty runs without one"; failed="$$failed $$target"; continue; fi; \
	  (cd $$dir && $(VCOVERAGE) --write $$merged/$$target.dat $$(find . -name '*.dat' -size +0)) \
	    || { echo "FAIL $$target: merge failed"; failed="$$failed $$target"; }; \
	done; \
	{ $(VCOVERAGE) --write $$merged/all.dat $$merged/test-*.dat && \
	  $(VCOVERAGE) --report summary $$merged/all.dat > $$merged/summary.txt && \
	  $(VCOVERAGE) --write-info $$merged/all.info $$merged/all.dat && \
	  $(VCOVERAGE) --annotate $$merged/annotated $$merged/all.dat > /dev/null; } || failed="$$failed merge"; \
	python3 dv/scripts/coverage_report.py --root $(CURDIR) --summary $$merged/summary.txt \
	  --info $$merged/all.info --started $$data/started --waivers $(COVERAGE_WAIVERS) --groups 10 \
	  $$merged/all.dat || failed="$$failed report"; \
	if [ -n "$$failed" ]; then echo "coverage: FAIL$$failed"; exit 1; fi
