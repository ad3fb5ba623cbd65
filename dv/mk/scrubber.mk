# Scrubber testbench: owner and memory models, named seeds, assertions on.
SCRUB_BUILD  := $(BUILD)/scrubber
SCRUB_RTL    := rtl/pkg/gs_pkg.sv rtl/if/gs_scrub_if.sv rtl/if/gs_window_if.sv rtl/common/gs_tmr_reg.sv \
                rtl/common/gs_secded_enc.sv rtl/common/gs_secded_dec.sv $(shell cat rtl/scrub/scrub.f)
SCRUB_TB     := dv/tb/scrubber/tb_gs_scrubber.vlt dv/tb/scrubber/tb_gs_scrubber.sv
SCRUB_VFLAGS := --x-assign unique --x-initial unique
SCRUB_TESTS  := init:power-up-twice walk:full-pass-wrap slots:busy-owners revisit:busiest-owners \
                writeback:drop-races reports:both-tcms once_only:sticky-doubles window:held-core-loads

UNIT_TESTS += test-scrubber

.PHONY: test-scrubber lint-scrubber

test-scrubber: $(SCRUB_BUILD)/sim
	@set -e; for pair in $(SCRUB_TESTS); do \
	  test=$${pair%%:*}; name=$${pair##*:}; \
	  seed=$$(printf '%s' "$$name" | cksum | awk '{print $$1 % 2147483647}'); \
	  $(SCRUB_BUILD)/sim +test=$$test +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed $(COVERAGE_RUNARGS) \
	    | tee $(SCRUB_BUILD)/$$test-$$name.log; \
	  grep -q '^PASS' $(SCRUB_BUILD)/$$test-$$name.log; \
	done
	@set -e; name=replica-flips; \
	  seed=$$(printf '%s' "$$name" | cksum | awk '{print $$1 % 2147483647}'); \
	  for run in clean upsets; do \
	    flags=""; [ $$run = upsets ] && flags=+upsets; \
	    $(SCRUB_BUILD)/sim +test=replica_upsets +seed=$$seed $$flags +trace=$(SCRUB_BUILD)/trace-$$run.txt \
	      +verilator+rand+reset+2 +verilator+seed+$$seed $(COVERAGE_RUNARGS) | tee $(SCRUB_BUILD)/replica_upsets-$$run.log; \
	    grep -q '^PASS' $(SCRUB_BUILD)/replica_upsets-$$run.log; \
	  done; \
	  cmp $(SCRUB_BUILD)/trace-clean.txt $(SCRUB_BUILD)/trace-upsets.txt; \
	  echo "PASS port trace identical with replica upsets"

$(SCRUB_BUILD)/sim: $(SCRUB_RTL) $(SCRUB_TB) rtl/scrub/scrub.f
	@mkdir -p $(SCRUB_BUILD)
	$(VSIM) $(SCRUB_VFLAGS) --top-module tb_gs_scrubber -Mdir $(SCRUB_BUILD)/obj -o sim $(SCRUB_RTL) $(SCRUB_TB) \
	  > $(SCRUB_BUILD)/build.log 2>&1 || { cat $(SCRUB_BUILD)/build.log; exit 1; }
	cp $(SCRUB_BUILD)/obj/sim $@

# The unit is not in the top yet, so it is linted here: Verilator through the
# testbench, which connects every interface, and slang on the unit alone.
lint-scrubber:
	$(VERILATOR) --lint-only -Wall --timing --top-module tb_gs_scrubber rtl/lint/waivers.vlt $(SCRUB_RTL) $(SCRUB_TB)
	$(SLANG) --top gs_scrubber --allow-toplevel-iface-ports --error-limit=20 -Wextra $(SCRUB_RTL)
