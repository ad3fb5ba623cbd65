CKPT_BUILD := $(BUILD)/checkpoint
CKPT_SEEDS := store-burst device-load-rollback close-storm journal-upset bank-upset restore-upset ctrl-reset \
  end-decode-rollback restore-writeback-upset \
  walker-meets-drain three-readers three-reports hold-close

UNIT_TESTS += test-checkpoint

.PHONY: test-checkpoint model

$(CKPT_BUILD)/tb/Vtb_checkpoint: rtl/ckpt/checkpoint.f $(wildcard rtl/ckpt/*.sv) $(wildcard dv/tb/checkpoint/*)
	@mkdir -p $(CKPT_BUILD)/tb
	$(VSIM) --top-module tb_checkpoint --Mdir $(CKPT_BUILD)/tb -o Vtb_checkpoint \
	  dv/tb/checkpoint/public.vlt -f $(COMMON_F) -f rtl/ckpt/checkpoint.f \
	  dv/tb/checkpoint/tb_checkpoint.sv

test-checkpoint: $(CKPT_BUILD)/tb/Vtb_checkpoint
	@set -e; for seed in $(CKPT_SEEDS); do \
	  $< +seed=$$seed $(COVERAGE_RUNARGS) > $(CKPT_BUILD)/tb/$$seed.log; \
	  grep -E '^(seed|device|bank|controlled|rollback requests|PASS|FAIL|ERROR)' $(CKPT_BUILD)/tb/$$seed.log; \
	  grep -q '^PASS' $(CKPT_BUILD)/tb/$$seed.log; \
	done

# Murphi models, outside CI
CKPT_MODELS := protocol wstage

model: $(addprefix $(CKPT_BUILD)/model/,$(CKPT_MODELS))
	@set -e; for m in $(CKPT_MODELS); do \
	  echo "== $$m"; \
	  timeout 300 $(CKPT_BUILD)/model/$$m > $(CKPT_BUILD)/model/$$m.log || true; \
	  tail -n 4 $(CKPT_BUILD)/model/$$m.log; \
	  grep -q 'No error found' $(CKPT_BUILD)/model/$$m.log; \
	done

$(CKPT_BUILD)/model/%: dv/murphi/%.m
	@mkdir -p $(CKPT_BUILD)/model
	rumur --deadlock-detection stuck --output $@.c $<
	$(CC) -std=c11 -O2 -mcx16 -o $@ $@.c -lpthread
