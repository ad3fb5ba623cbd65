[tasks]
prove
long_refusals
stale_write_back

[options]
prove: mode prove
prove: depth 20
long_refusals: mode bmc
long_refusals: depth 40
long_refusals: expect fail
stale_write_back: mode bmc
stale_write_back: depth 40
stale_write_back: expect fail

[engines]
smtbmc yices

[script]
prove: read_slang --top gs_tcm_itcm_fv gs_pkg.sv gs_scrub_if.sv gs_window_if.sv gs_tcm_if.sv gs_fe_ctrl_if.sv gs_fetch_if.sv gs_pmp_if.sv gs_tmr_reg.sv gs_secded_enc.sv gs_secded_dec.sv gs_scrub_lane.sv gs_pmp.sv gs_rvc_expand.sv gs_btb.sv gs_ras.sv gs_fe_queue.sv gs_frontend.sv gs_tcm_itcm_props.sv gs_tcm_itcm_fv.sv
long_refusals: read_slang --top gs_tcm_itcm_fv -D LONG_REFUSALS gs_pkg.sv gs_scrub_if.sv gs_window_if.sv gs_tcm_if.sv gs_fe_ctrl_if.sv gs_fetch_if.sv gs_pmp_if.sv gs_tmr_reg.sv gs_secded_enc.sv gs_secded_dec.sv gs_scrub_lane.sv gs_pmp.sv gs_rvc_expand.sv gs_btb.sv gs_ras.sv gs_fe_queue.sv gs_frontend.sv gs_tcm_itcm_props.sv gs_tcm_itcm_fv.sv
stale_write_back: read_slang --top gs_tcm_itcm_fv gs_pkg.sv gs_scrub_if.sv gs_window_if.sv gs_tcm_if.sv gs_fe_ctrl_if.sv gs_fetch_if.sv gs_pmp_if.sv gs_tmr_reg.sv gs_secded_enc.sv gs_secded_dec.sv planted/gs_scrub_lane.sv gs_pmp.sv gs_rvc_expand.sv gs_btb.sv gs_ras.sv gs_fe_queue.sv gs_frontend.sv gs_tcm_itcm_props.sv gs_tcm_itcm_fv.sv
prep -top gs_tcm_itcm_fv
stale_write_back: chformal -assert -remove c:* c:write_back_after_window_write %d

[files]
rtl/pkg/gs_pkg.sv
rtl/if/gs_scrub_if.sv
rtl/if/gs_window_if.sv
rtl/if/gs_tcm_if.sv
rtl/if/gs_fe_ctrl_if.sv
rtl/if/gs_fetch_if.sv
rtl/if/gs_pmp_if.sv
rtl/common/gs_tmr_reg.sv
rtl/common/gs_secded_enc.sv
rtl/common/gs_secded_dec.sv
rtl/scrub/gs_scrub_lane.sv
rtl/core/gs_pmp.sv
rtl/core/gs_rvc_expand.sv
rtl/core/gs_btb.sv
rtl/core/gs_ras.sv
rtl/core/gs_fe_queue.sv
rtl/core/gs_frontend.sv
dv/formal/tcm/gs_tcm_itcm_props.sv
dv/formal/tcm/gs_tcm_itcm_fv.sv
stale_write_back: planted/gs_scrub_lane.sv ${FORMAL_TCM_PLANTED}/gs_scrub_lane.sv
