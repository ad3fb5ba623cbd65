# Counter saturation at the top level
# top.mk is read after this file, so the harness path is spelled out here.
COUNTER_HARNESS = $(BUILD)/harness/obj/gs_harness
COUNTER_SPIN    = $(BUILD)/harness/programs/spin.elf
COUNTER_CASES  := dv/tests/cases/counters
COUNTER_RUN     = $(BUILD)/harness/runs/counter_saturation

# One replica bit of the scrubber timer upset in every cycle of each stretch
# (first edge, edge after the last), added to the upsets of the case file
COUNTER_TIMER     := gs_subsystem.u_scrubber.u_timer_q
COUNTER_STRETCHES := 100:65634 65700:66700

.PHONY: test-top-counter-saturation

$(COUNTER_SPIN): $(COUNTER_CASES)/spin.S
	@mkdir -p $(@D)
	$(RV_PREFIX)gcc -march=rv32imc_zicsr -mabi=ilp32 -nostdlib -Wl,-N -Wl,--no-warn-rwx-segments \
	    -Ttext=0x10000000 -o $@ $<

# The program never ends, so the run stops with the dump at a fixed edge and
# ends with status dumped.
test-top-counter-saturation: $(COUNTER_HARNESS) $(COUNTER_SPIN) $(COUNTER_CASES)/saturation.inject \
    $(COUNTER_CASES)/saturation.apb dv/scripts/check_safety_counts.py
	@rm -rf $(COUNTER_RUN) && mkdir -p $(COUNTER_RUN)
	@{ cat $(COUNTER_CASES)/saturation.inject; \
	  for stretch in $(COUNTER_STRETCHES); do \
	    awk -v first=$${stretch%:*} -v last=$${stretch#*:} 'BEGIN { for (c = first; c < last; c++) \
	      printf "%d $(COUNTER_TIMER) %s %d\n", c, substr("abc", c % 3 + 1, 1), c % 15 }'; \
	  done; } > $(COUNTER_RUN).inject
	@$(COUNTER_HARNESS) +elf=$(COUNTER_SPIN) +out=$(COUNTER_RUN) +seed=counter-saturation +max_cycles=70000 \
	    +inject=$(COUNTER_RUN).inject +apb=$(COUNTER_CASES)/saturation.apb +apb_dump_at=67200 \
	    > $(COUNTER_RUN)/harness.out 2>&1; \
	if grep '^FAIL cycle' $(COUNTER_RUN)/harness.out || ! grep -q ' end status=dumped' $(COUNTER_RUN)/events.log; \
	then echo "FAIL test-top-counter-saturation: harness run, see $(COUNTER_RUN)/harness.out"; exit 1; fi
	python3 dv/scripts/check_safety_counts.py $(COUNTER_RUN) --bus --saturated 6,0 --step-over

TOP_TESTS += test-top-counter-saturation
