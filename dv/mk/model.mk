# Reference model, built into build/model-ref/gs_ref_model
MODEL_CXX     ?= g++
MODEL_BUILD   := $(BUILD)/model-ref
MODEL_BIN     := $(MODEL_BUILD)/gs_ref_model
MODEL_SOURCES := $(wildcard dv/model/*.cpp) dv/harness/gs_test_devices.cpp dv/harness/gs_timetag_model.cpp
MODEL_HEADERS := $(wildcard dv/model/*.h) dv/harness/gs_test_devices.h dv/harness/gs_timetag.h

.PHONY: model-build model-selfcheck

model-build: $(MODEL_BIN)

$(MODEL_BIN): $(MODEL_SOURCES) $(MODEL_HEADERS)
	@mkdir -p $(@D)
	$(MODEL_CXX) -std=c++17 -O2 -g -Wall -Wextra -Idv/model -Idv/harness -o $@ $(MODEL_SOURCES)

# Every program run alone on the model must end with a TOHOST pass. The
# time-tag programs wait for PPS edges, so every run gets the pulse train of
# test-top-timetag.
model-selfcheck: $(MODEL_BIN) programs
	@status=0; for elf in $(PROGRAM_ELFS); do \
	    printf '%-40s ' $$elf; $(MODEL_BIN) --quiet --pps 4000:3000 $$elf || status=1; \
	done; exit $$status

# Every top-level run is checked against the model as well as Spike
export GS_REF_MODEL := $(MODEL_BIN)
test-top-smoke test-top-isa: $(MODEL_BIN)
