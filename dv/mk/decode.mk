# Unit tests of the decode stage: decoder table, register file and the stage with forwarding.
DECODE_BUILD   := $(BUILD)/decode
DECODE_BENCHES := decoder regfile decode
DECODE_RTL     := rtl/pkg/gs_pkg.sv rtl/if/*.sv rtl/common/gs_tmr_reg.sv rtl/common/gs_prefix_adder.sv rtl/common/gs_secded_enc.sv \
                  rtl/common/gs_secded_dec.sv rtl/core/gs_pipe_ctrl.sv $(shell cat rtl/core/decode.f)

# Every register and array word starts from random values before reset
DECODE_VFLAGS  := --x-assign unique --x-initial unique
DECODE_RUNARGS := +verilator+rand+reset+2 +verilator+seed+$(shell printf 'decode' | cksum | awk '{print $$1 % 2147483647}')

UNIT_TESTS += test-decode

.PHONY: test-decode $(addprefix test-decode-,$(DECODE_BENCHES))

test-decode: $(addprefix test-decode-,$(DECODE_BENCHES))

$(addprefix test-decode-,$(DECODE_BENCHES)): test-decode-%:
	@mkdir -p $(DECODE_BUILD)/$*
	$(VSIM) $(DECODE_VFLAGS) --top-module tb_$* -Mdir $(DECODE_BUILD)/$* -o sim \
	    $(DECODE_RTL) dv/tb/decode/tb_$*.sv
	$(DECODE_BUILD)/$*/sim $(DECODE_RUNARGS) $(COVERAGE_RUNARGS)
