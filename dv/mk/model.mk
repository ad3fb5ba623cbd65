# Reference model, built into build/model-ref/gs_ref_model
MODEL_CXX     ?= g++
MODEL_BUILD   := $(BUILD)/model-ref
MODEL_BIN     := $(MODEL_BUILD)/gs_ref_model
MODEL_SOURCES := $(wildcard dv/model/*.cpp) dv/harness/gs_test_devices.cpp
MODEL_HEADERS := $(wildcard dv/model/*.h) dv/harness/gs_test_devices.h

.PHONY: model-build model-selfcheck

model-build: $(MODEL_BIN)

$(MODEL_BIN): $(MODEL_SOURCES) $(MODEL_HEADERS)
	@mkdir -p $(@D)
	$(MODEL_CXX) -std=c++17 -O2 -g -Wall -Wextra -Idv/model -Idv/harness -o $@ $(MODEL_SOURCES)

# Every program run alone on the model must end with a TOHOST pass
model-selfcheck: $(MODEL_BIN) programs
	@status=0; for elf in $(PROGRAM_ELFS); do \
	    printf '%-40s ' $$elf; $(MODEL_BIN) --quiet $$elf || status=1; \
	done; exit $$status

# Every top-level run is checked against the model as well as Spike
export GS_REF_MODEL := $(MODEL_BIN)
test-top-smoke test-top-isa: $(MODEL_BIN)
