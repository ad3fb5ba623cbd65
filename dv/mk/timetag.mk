# Time tags, PPS steps and the timer at the top level
TIMETAG_TEST = python3 dv/model/timetag_test.py --harness $(HARNESS_BIN) --model $(MODEL_BIN) \
               --programs $(PROG_BUILD) --latency $(HARNESS_LATENCY) --jobs $(JOBS)
TIMETAG_RUNS = $(HARNESS_RUNS)/timetag

.PHONY: test-top-timetag test-top-timetag-corner test-top-timetag-rollback

# The harness variables come from top.mk, which is read after this file.
.SECONDEXPANSION:
test-top-timetag test-top-timetag-corner test-top-timetag-rollback: $$(HARNESS_BIN) $$(MODEL_BIN) programs

test-top-timetag:
	$(TIMETAG_TEST) directed --out $(TIMETAG_RUNS)

test-top-timetag-corner:
	$(TIMETAG_TEST) corner --out $(TIMETAG_RUNS)

test-top-timetag-rollback:
	$(TIMETAG_TEST) rollback --out $(TIMETAG_RUNS)

TOP_TESTS += test-top-timetag test-top-timetag-corner test-top-timetag-rollback
