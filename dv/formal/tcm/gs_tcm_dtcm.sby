[tasks]
prove
unmarked_window
late_window
stale_write_back

[options]
prove: mode prove
prove: depth 20
unmarked_window: mode bmc
unmarked_window: depth 40
unmarked_window: expect fail
late_window: mode bmc
late_window: depth 64
late_window: expect fail
stale_write_back: mode bmc
stale_write_back: depth 40
stale_write_back: expect fail

[engines]
smtbmc yices

[script]
prove: read_slang --top gs_tcm_dtcm_fv gs_pkg.sv gs_scrub_if.sv gs_window_if.sv gs_tcm_if.sv gs_tmr_reg.sv gs_secded_enc.sv gs_secded_dec.sv gs_scrub_lane.sv gs_lsu_dtcm.sv gs_tcm_dtcm_props.sv gs_tcm_dtcm_fv.sv
unmarked_window: read_slang --top gs_tcm_dtcm_fv -D UNMARKED_WINDOW gs_pkg.sv gs_scrub_if.sv gs_window_if.sv gs_tcm_if.sv gs_tmr_reg.sv gs_secded_enc.sv gs_secded_dec.sv gs_scrub_lane.sv gs_lsu_dtcm.sv gs_tcm_dtcm_props.sv gs_tcm_dtcm_fv.sv
late_window: read_slang --top gs_tcm_dtcm_fv -D LATE_WINDOW gs_pkg.sv gs_scrub_if.sv gs_window_if.sv gs_tcm_if.sv gs_tmr_reg.sv gs_secded_enc.sv gs_secded_dec.sv gs_scrub_lane.sv gs_lsu_dtcm.sv gs_tcm_dtcm_props.sv gs_tcm_dtcm_fv.sv
stale_write_back: read_slang --top gs_tcm_dtcm_fv gs_pkg.sv gs_scrub_if.sv gs_window_if.sv gs_tcm_if.sv gs_tmr_reg.sv gs_secded_enc.sv gs_secded_dec.sv gs_scrub_lane.sv planted/gs_lsu_dtcm.sv gs_tcm_dtcm_props.sv gs_tcm_dtcm_fv.sv
prep -top gs_tcm_dtcm_fv
stale_write_back: chformal -assert -remove c:* c:write_back_after_write %d

[files]
rtl/pkg/gs_pkg.sv
rtl/if/gs_scrub_if.sv
rtl/if/gs_window_if.sv
rtl/if/gs_tcm_if.sv
rtl/common/gs_tmr_reg.sv
rtl/common/gs_secded_enc.sv
rtl/common/gs_secded_dec.sv
rtl/scrub/gs_scrub_lane.sv
rtl/lsu/gs_lsu_dtcm.sv
dv/formal/tcm/gs_tcm_dtcm_props.sv
dv/formal/tcm/gs_tcm_dtcm_fv.sv
stale_write_back: planted/gs_lsu_dtcm.sv ${FORMAL_TCM_PLANTED}/gs_lsu_dtcm.sv
