[tasks]
prove
early_request

[options]
prove: mode prove
prove: depth 4
early_request: mode bmc
early_request: depth 40
early_request: expect fail

[engines]
# Bitwuzla closes the induction in under a minute. Yices found no proof in
# 40 minutes once the drain slot registers were part of the state.
smtbmc bitwuzla

[script]
prove: read_slang gs_pkg.sv gs_ckpt_if.sv gs_rf_if.sv gs_tmr_reg.sv gs_secded_enc.sv gs_secded_dec.sv gs_checkpoint_interval.sv gs_checkpoint.sv gs_checkpoint_fv.sv --top gs_checkpoint_fv
early_request: read_slang -DREQUEST_DURING_COPY gs_pkg.sv gs_ckpt_if.sv gs_rf_if.sv gs_tmr_reg.sv gs_secded_enc.sv gs_secded_dec.sv gs_checkpoint_interval.sv gs_checkpoint.sv gs_checkpoint_fv.sv --top gs_checkpoint_fv
prep -top gs_checkpoint_fv

[files]
rtl/pkg/gs_pkg.sv
rtl/if/gs_ckpt_if.sv
rtl/if/gs_rf_if.sv
rtl/common/gs_tmr_reg.sv
rtl/common/gs_secded_enc.sv
rtl/common/gs_secded_dec.sv
rtl/ckpt/gs_checkpoint_interval.sv
rtl/ckpt/gs_checkpoint.sv
dv/formal/ckpt/gs_checkpoint_fv.sv
