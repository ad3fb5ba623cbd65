# Line, branch and cover-property coverage of the unit and top-level tests, outside CI.
# Every test target runs in an instrumented build of its own folder and writes
# its coverage files into COVERAGE_DIR, one file per simulation.
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_DATA  := $(abspath $(COVERAGE_BUILD))/data
COVERAGE_HOOKS := $(abspath $(BUILD))/coverage-hooks
VCOVERAGE      ?= verilator_coverage

# The voted-register proof runs no simulation
COVERAGE_UNIT_TESTS = $(filter-out test-formal-tmr,$(UNIT_TESTS))

ifneq ($(COVERAGE_DIR),)
export GS_COVERAGE_DIR := $(COVERAGE_DIR)
endif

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

coverage_hook = $(if $(COVERAGE_DIR),$(shell mkdir -p $(COVERAGE_HOOKS))$(file >$(COVERAGE_HOOKS)/$(1).sv,$(call coverage_hook_source,$(1)))$(COVERAGE_HOOKS)/$(1).sv)

.PHONY: coverage

# Every target runs even after a failure, so the table shows what was reached.
# A failed target, a run without a coverage file, a failed merge or RTL edited
# during the runs fails the whole target at the end. The instrumented builds
# start clean every time, because a bench whose sources changed while it was
# being built looks up to date to make afterwards.
coverage:
	@rm -rf $(COVERAGE_BUILD) && mkdir -p $(COVERAGE_DATA) && touch $(COVERAGE_DATA)/started
	@start=$$(date +%s); failed=""; \
	for target in $(COVERAGE_UNIT_TESTS) $(TOP_TESTS); do \
	  dir=$(COVERAGE_DATA)/$$target; mkdir -p $$dir; \
	  echo "== $$target"; \
	  $(MAKE) --no-print-directory BUILD=$(COVERAGE_BUILD) COVERAGE_DIR=$$dir $$target \
	    || { echo "FAIL $$target: test failed"; failed="$$failed $$target"; }; \
	  written=$$(find $$dir -name '*.dat' -size +0 | wc -l); empty=$$(find $$dir -name '*.dat' -empty | wc -l); \
	  echo "$$target: $$written coverage files"; \
	  if [ $$written -eq 0 ] || [ $$empty -ne 0 ]; then \
	    echo "FAIL $$target: $$empty runs wrote no coverage file"; failed="$$failed $$target"; fi; \
	  [ $$written -eq 0 ] || $(VCOVERAGE) --unlink --write $(COVERAGE_DATA)/$$target.dat $$(find $$dir -name '*.dat' -size +0) \
	    || { echo "FAIL $$target: merge failed"; failed="$$failed $$target"; }; \
	done; \
	data=$(COVERAGE_DATA); \
	unit=$$(for t in $(COVERAGE_UNIT_TESTS); do [ ! -f $$data/$$t.dat ] || echo $$data/$$t.dat; done); \
	top=$$(for t in $(TOP_TESTS); do [ ! -f $$data/$$t.dat ] || echo $$data/$$t.dat; done); \
	{ [ -n "$$unit" ] && $(VCOVERAGE) --write $$data/unit.dat $$unit; } || failed="$$failed unit-merge"; \
	{ [ -n "$$top" ] && $(VCOVERAGE) --write $$data/top.dat $$top; } || failed="$$failed top-merge"; \
	$(VCOVERAGE) --write $$data/merged.dat $$data/unit.dat $$data/top.dat && \
	$(VCOVERAGE) --report summary $$data/merged.dat > $$data/summary.txt && \
	$(VCOVERAGE) --write-info $$data/merged.info $$data/merged.dat && \
	$(VCOVERAGE) --annotate $$data/annotated $$data/merged.dat > /dev/null || failed="$$failed merge"; \
	python3 dv/scripts/coverage_report.py --root $(CURDIR) --summary $$data/summary.txt \
	  --info $$data/merged.info --started $$data/started --groups 10 $$data/merged.dat || failed="$$failed report"; \
	echo "coverage: $$(( $$(date +%s) - start )) s"; \
	if [ -n "$$failed" ]; then echo "coverage: FAIL$$failed"; exit 1; fi
