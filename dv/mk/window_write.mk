# Window write after a fatal error, against store drains and the scrubber on one DTCM word
WINDOW_WRITE_ELF  = $(BUILD)/harness/programs/window_write.elf
WINDOW_WRITE_RUNS = $(BUILD)/harness/runs/window_write

.PHONY: test-top-window-write

$(WINDOW_WRITE_ELF): dv/tests/cases/window_write/window_write.S
	@mkdir -p $(@D)
	$(RV_PREFIX)gcc -march=rv32imc_zicsr -mabi=ilp32 -nostdlib -Wl,-N -Wl,--no-warn-rwx-segments \
	    -Ttext=0x10000000 -o $@ $<

test-top-window-write: $(HARNESS_BIN) $(WINDOW_WRITE_ELF)
	python3 dv/scripts/top_tests.py window-write --harness $(HARNESS_BIN) --elf $(WINDOW_WRITE_ELF) \
	    --out $(WINDOW_WRITE_RUNS) --jobs $(JOBS)
TOP_TESTS += test-top-window-write

# A wfi held in W after the fatal error, with an interrupt that would wake it
# without a trap. The window write must survive the interrupt, the program
# must never finish, and no assertion may stop the run. W raises close_req
# while the wfi waits there, so it must be high at the fatal error, and a copy
# of the trace without its rise must fail that check.
WINDOW_WFI_ELF  = $(PROG_BUILD)/window_wfi_hold.elf
WINDOW_WFI_APB  = dv/tests/cases/window_write/wfi_hold.apb
WINDOW_WFI_RUN  = $(BUILD)/harness/runs/window_wfi_hold

.PHONY: test-top-window-wfi

$(WINDOW_WFI_ELF): dv/tests/cases/window_write/wfi_hold.S $(PROG_COMMON) $(PROG_HEADERS) | programs-toolchain
	@mkdir -p $(@D)
	$(RV_CC) $(PROG_CFLAGS) $(PROG_LDFLAGS) -o $@ $(PROG_COMMON) $<

test-top-window-wfi: $(HARNESS_BIN) $(WINDOW_WFI_ELF) $(WINDOW_WFI_APB)
	@rm -rf $(WINDOW_WFI_RUN) && mkdir -p $(WINDOW_WFI_RUN)
	@$(HARNESS_BIN) +elf=$(WINDOW_WFI_ELF) +out=$(WINDOW_WFI_RUN) +seed=window-wfi-hold +axi_latency=0:0 \
	    +max_cycles=20000 +apb=$(WINDOW_WFI_APB) +tcm_trace > $(WINDOW_WFI_RUN)/harness.out 2>&1 || true
	@cd $(WINDOW_WFI_RUN) && failed=0; \
	grep -q '^[0-9]* fatal level=1' events.log || { echo "FAIL test-top-window-wfi: no fatal error"; failed=1; }; \
	awk '$$2 == "fatal" && $$3 == "level=1" && !fatal { fatal = $$1 } \
	     $$2 == "irq" && $$4 == "level=1" && !irq { irq = $$1 } END { exit !(fatal && irq > fatal) }' events.log \
	  || { echo "FAIL test-top-window-wfi: the interrupt did not rise after the fatal error"; failed=1; }; \
	fatal=$$(awk '$$2 == "fatal" && $$3 == "level=1" { print $$1; exit }' events.log); \
	in_w='$$2 == "c" && $$3 == "close_req" && $$1 <= fatal { level = $$4 } END { exit !(fatal && level == 1) }'; \
	awk -v fatal="$$fatal" "$$in_w" tcm.log \
	  || { echo "FAIL test-top-window-wfi: close_req low at the fatal error at edge $$fatal, so W held no wfi"; failed=1; }; \
	grep -v ' c close_req ' tcm.log > tcm_planted.log; \
	! awk -v fatal="$$fatal" "$$in_w" tcm_planted.log \
	  || { echo "FAIL test-top-window-wfi: the copy without close_req passed the wfi check"; failed=1; }; \
	grep -q 'apb write=1 addr=0x50320 data=0xc0ffee00 strb=0xf slverr=0' events.log \
	  || { echo "FAIL test-top-window-wfi: window write refused or missing"; failed=1; }; \
	grep -q 'apb write=0 addr=0x50320 data=0xc0ffee00 strb=0x0 slverr=0' events.log \
	  || { echo "FAIL test-top-window-wfi: window read does not return the window write"; failed=1; }; \
	grep -q 'watchdog expired after 20000 cycles' harness.out \
	  || { echo "FAIL test-top-window-wfi: the run ended early, the wfi committed or an assertion fired"; failed=1; }; \
	test $$failed -eq 0 && echo "PASS test-top-window-wfi"
TOP_TESTS += test-top-window-wfi
