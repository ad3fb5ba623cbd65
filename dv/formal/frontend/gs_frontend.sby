[tasks]
prove
cover
planted

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 16
planted: mode bmc
planted: depth 16
planted: expect fail

[engines]
smtbmc yices

[script]
read_slang --top gs_frontend_fv gs_pkg.sv gs_fe_ctrl_if.sv gs_fetch_if.sv gs_tcm_if.sv gs_scrub_if.sv gs_pmp_if.sv gs_tmr_reg.sv gs_secded_dec.sv gs_pmp.sv gs_rvc_expand.sv gs_btb.sv gs_ras.sv gs_fe_queue.sv gs_frontend.sv gs_frontend_fv.sv
setundef -undriven -anyseq
# The BTB, return stack and fetch PMP answers are free, which covers every
# answer they can give and keeps the induction short
cutpoint w:u_dut.btb_hit w:u_dut.btb_offset w:u_dut.btb_target w:u_dut.btb_kind w:u_dut.btb_taken w:u_dut.ras_top w:u_dut.ras_ptr w:u_dut.pmp_allow
prep -top gs_frontend_fv
# test-formal-frontend names the one assertion a planted copy must fail
planted: chformal -assert -remove c:* c:*PLANTED_ASSERTION %d

[files]
rtl/pkg/gs_pkg.sv
rtl/if/gs_fe_ctrl_if.sv
rtl/if/gs_fetch_if.sv
rtl/if/gs_tcm_if.sv
rtl/if/gs_scrub_if.sv
rtl/if/gs_pmp_if.sv
rtl/common/gs_tmr_reg.sv
rtl/common/gs_secded_dec.sv
rtl/core/gs_pmp.sv
rtl/core/gs_rvc_expand.sv
rtl/core/gs_btb.sv
rtl/core/gs_ras.sv
rtl/core/gs_fe_queue.sv
rtl/core/gs_frontend.sv
dv/formal/frontend/gs_frontend_fv.sv
