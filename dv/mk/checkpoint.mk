CKPT_BUILD := $(BUILD)/checkpoint
CKPT_SEEDS := store-burst device-load-rollback close-storm journal-upset bank-upset

UNIT_TESTS += test-checkpoint

.PHONY: test-checkpoint model

$(CKPT_BUILD)/tb/Vgs_checkpoint_tb: rtl/ckpt/checkpoint.f $(wildcard rtl/ckpt/*.sv) $(wildcard dv/tb/checkpoint/*)
	@mkdir -p $(CKPT_BUILD)/tb
	$(VSIM) --top-module gs_checkpoint_tb --Mdir $(CKPT_BUILD)/tb -o Vgs_checkpoint_tb \
	  dv/tb/checkpoint/checkpoint.vlt -f $(COMMON_F) -f rtl/ckpt/checkpoint.f \
	  -f dv/tb/checkpoint/tb.f

test-checkpoint: $(CKPT_BUILD)/tb/Vgs_checkpoint_tb
	@set -e; for seed in $(CKPT_SEEDS); do \
	  $< +seed=$$seed | tee $(CKPT_BUILD)/tb/$$seed.log | tail -n 3; \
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
