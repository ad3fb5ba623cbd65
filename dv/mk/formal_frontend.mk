# Proof of the front end's empty signal. Each row of planted.tsv is a copy of
# gs_frontend.sv with one line of the empty logic changed, and the bounded
# run of that copy, with every other assertion removed, must fail the named
# assertion. The target fails if a copy passes.
FORMAL_FRONTEND_DIR := $(BUILD)/formal/frontend

.PHONY: test-formal-frontend
formal: test-formal-frontend

test-formal-frontend:
	mkdir -p $(FORMAL_FRONTEND_DIR)
	sby -f -j $(JOBS) --prefix $(FORMAL_FRONTEND_DIR)/run dv/formal/frontend/gs_frontend.sby prove cover
	@set -e; tail -n +2 dv/formal/frontend/planted.tsv | while IFS=$$'\t' read -r copy assertion old new; do \
	  folder=$(abspath $(FORMAL_FRONTEND_DIR))/$$copy; rm -rf $$folder; mkdir -p $$folder; \
	  [ "$$(grep -cF -- "$$old" rtl/core/gs_frontend.sv)" = 1 ] || { echo "FAIL $$copy: line not found once"; exit 1; }; \
	  OLD="$$old" NEW="$$new" perl -pe 's/\Q$$ENV{OLD}\E/$$ENV{NEW}/' rtl/core/gs_frontend.sv > $$folder/gs_frontend.sv; \
	  [ "$$(grep -cF -- "$$new" $$folder/gs_frontend.sv)" = 1 ] || { echo "FAIL $$copy: line not replaced"; exit 1; }; \
	  grep -Eq "\b$$assertion :( |$$)" dv/formal/frontend/gs_frontend_fv.sv || { echo "FAIL $$copy: no assertion $$assertion"; exit 1; }; \
	  sed -e "s#^rtl/core/gs_frontend.sv\$$#$$folder/gs_frontend.sv#" -e "s#PLANTED_ASSERTION#$$assertion#" \
	    dv/formal/frontend/gs_frontend.sby > $$folder/planted.sby; \
	  grep -q "^$$folder/gs_frontend.sv\$$" $$folder/planted.sby || { echo "FAIL $$copy: copy not read"; exit 1; }; \
	  sby -f --prefix $$folder/run $$folder/planted.sby planted > $$folder/sby.log \
	    || { echo "FAIL $$copy: planted copy passed"; exit 1; }; \
	  grep -Eq "Assert failed in gs_frontend_fv: $$assertion( |$$)" $$folder/sby.log \
	    || { echo "FAIL $$copy: $$assertion did not fail"; exit 1; }; \
	  echo "$$copy: $$assertion failed"; \
	done
	@echo "test-formal-frontend: empty signal proved, covers reached, every planted copy caught"
