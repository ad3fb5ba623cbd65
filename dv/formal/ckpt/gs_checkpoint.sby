[tasks]
prove
early_request
decoder
single one_bit
double two_bits
cover_single one_bit
cover_double two_bits
single_planted one_bit planted
double_planted two_bits planted

[options]
prove: mode prove
prove: depth 4
early_request: mode bmc
early_request: depth 40
early_request: expect fail
decoder: mode bmc
decoder: depth 1
single: mode prove
single: depth 3
double: mode prove
double: depth 3
cover_single: mode cover
cover_single: depth 8
cover_double: mode cover
cover_double: depth 14
single_planted: mode bmc
single_planted: depth 10
single_planted: expect fail
double_planted: mode bmc
double_planted: depth 10
double_planted: expect fail

[engines]
# Bitwuzla closes the restore induction in under a minute and the single-bit
# upset one in about three. Yices found no proof in 40 minutes once the drain
# slot registers were part of the state.
smtbmc bitwuzla

[script]
prove: read_slang gs_pkg.sv gs_ckpt_if.sv gs_rf_if.sv gs_tmr_reg.sv gs_secded_enc.sv gs_secded_dec.sv gs_checkpoint_interval.sv gs_checkpoint.sv gs_checkpoint_fv.sv --top gs_checkpoint_fv
early_request: read_slang -DREQUEST_DURING_COPY gs_pkg.sv gs_ckpt_if.sv gs_rf_if.sv gs_tmr_reg.sv gs_secded_enc.sv gs_secded_dec.sv gs_checkpoint_interval.sv gs_checkpoint.sv gs_checkpoint_fv.sv --top gs_checkpoint_fv
one_bit: read_slang -G UPSET_BITS=1 gs_pkg.sv gs_ckpt_if.sv gs_rf_if.sv gs_tmr_reg.sv gs_secded_enc.sv gs_secded_dec.sv gs_checkpoint_interval.sv gs_checkpoint.sv gs_checkpoint_fv.sv --top gs_checkpoint_fv
two_bits: read_slang -G UPSET_BITS=2 gs_pkg.sv gs_ckpt_if.sv gs_rf_if.sv gs_tmr_reg.sv gs_secded_enc.sv gs_secded_dec.sv gs_checkpoint_interval.sv gs_checkpoint.sv gs_checkpoint_fv.sv --top gs_checkpoint_fv
decoder: read_slang gs_pkg.sv gs_secded_enc.sv gs_secded_dec.sv gs_journal_decoder_fv.sv --top gs_journal_decoder_fv
one_bit: cutpoint w:*g_entry*.u_dec.data_o w:*g_entry*.u_dec.single_o w:*g_entry*.u_dec.double_o
one_bit: cutpoint w:*.u_drain_enc.code_o w:*.u_overwrite_dec.*_o w:*.u_walk_dec.*_o w:*.u_restore_dec.*_o
one_bit: cutpoint w:*clean.u_append_enc.code_o w:*clean.u_fill_enc.code_o
two_bits: cutpoint w:*g_entry*.u_dec.data_o w:*g_entry*.u_dec.single_o w:*g_entry*.u_dec.double_o
prep -auto-top
~decoder: memory_map
# test-formal-ckpt-planted names the one assertion a planted copy must fail
planted: chformal -assert -remove c:* c:*PLANTED_ASSERTION %d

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
dv/formal/ckpt/gs_journal_decoder_fv.sv
