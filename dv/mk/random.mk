# Random instruction programs, each checked against Spike and the reference model like test-top-isa
RANDOM_COUNT      ?= 50
RANDOM_SEEDS      := $(addprefix random-,$(shell seq 0 $$(( $(RANDOM_COUNT) - 1 ))))
RANDOM_BUILD      := $(BUILD)/programs/random
RANDOM_RUNS       := $(BUILD)/harness/runs/random
RANDOM_MAX_CYCLES := 100000

.PHONY: test-top-random random-programs
.PRECIOUS: $(RANDOM_BUILD)/%.S

random-programs: $(RANDOM_SEEDS:%=$(RANDOM_BUILD)/%.elf)

$(RANDOM_BUILD)/%.S: dv/scripts/random_program.py
	@mkdir -p $(@D)
	python3 dv/scripts/random_program.py --seed $* --output $@

$(RANDOM_BUILD)/%.elf: $(RANDOM_BUILD)/%.S $(PROG_COMMON) $(PROG_HEADERS) | programs-toolchain
	$(RV_CC) $(PROG_CFLAGS) $(PROG_LDFLAGS) -o $@ $(PROG_COMMON) $<
	$(RV_OBJDUMP) -d $@ > $(@:.elf=.dis)

# Runs the given seeds JOBS at a time and fails unless every one passes.
# top.mk is read after this file, so the harness is named in full.
define random_runs
@mkdir -p $(RANDOM_RUNS)
@printf '%s\n' $(1) | xargs -P $(JOBS) -I{} sh -c \
  'dv/scripts/run_top_test.sh $(BUILD)/harness/obj/gs_harness $(RANDOM_BUILD)/{}.elf $(RANDOM_RUNS)/{} \
   +seed={} +axi_latency=$(HARNESS_LATENCY) +max_cycles=$(RANDOM_MAX_CYCLES) > $(RANDOM_RUNS)/{}.out 2>&1' || true
@passed=0; failed=0; \
for seed in $(1); do \
  if [ "$$(tail -n 1 $(RANDOM_RUNS)/$$seed.out 2> /dev/null)" = "PASS $$seed" ]; then passed=$$((passed + 1)); \
  else failed=$$((failed + 1)); echo "FAIL $$seed"; sed 's/^/    /' $(RANDOM_RUNS)/$$seed.out 2> /dev/null; fi; \
done; \
[ $$((passed + failed)) -gt 0 ] || { echo "FAIL no random seed to run"; failed=1; }; \
echo "$@: $$passed passed, $$failed failed"; \
[ $$failed -eq 0 ]
endef

RANDOM_CONTROL := $(RANDOM_RUNS)/control

# After the runs, one register value of the first seed's Spike log is changed
# in a copy, and the target fails unless the comparison rejects the copy.
test-top-random: $(BUILD)/harness/obj/gs_harness $(MODEL_BIN) $(RANDOM_SEEDS:%=$(RANDOM_BUILD)/%.elf)
	$(call random_runs,$(RANDOM_SEEDS))
	@rm -rf $(RANDOM_CONTROL) && mkdir -p $(RANDOM_CONTROL)
	@run=$(RANDOM_RUNS)/$(firstword $(RANDOM_SEEDS)); \
	awk '!done && / x[0-9]+ +0x[0-9a-f]+/ && ++writes == 500 { \
	       match($$0, / x[0-9]+ +0x[0-9a-f]+/); digit = substr($$0, RSTART + RLENGTH - 1, 1); \
	       $$0 = substr($$0, 1, RSTART + RLENGTH - 2) (digit == "0" ? "1" : "0") substr($$0, RSTART + RLENGTH); done = 1 } \
	     { print } END { exit !done }' $$run/spike_commits.log > $(RANDOM_CONTROL)/spike_commits.log || \
	  { echo "FAIL control: fewer than 500 register writes in $$run/spike_commits.log"; exit 1; }; \
	if python3 dv/scripts/compare_commits.py $$run/commits.log $(RANDOM_CONTROL)/spike_commits.log \
	    > $(RANDOM_CONTROL)/compare.out 2>&1; then \
	  echo "FAIL control: the edited Spike log of $$run was accepted"; exit 1; \
	fi; \
	echo "control: edited Spike log rejected, $$(head -n 1 $(RANDOM_CONTROL)/compare.out)"

TOP_TESTS += test-top-random
