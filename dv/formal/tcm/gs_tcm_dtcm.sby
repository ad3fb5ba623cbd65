[tasks]
prove
unmarked_window
late_window

[options]
prove: mode prove
prove: depth 20
unmarked_window: mode bmc
unmarked_window: depth 40
unmarked_window: expect fail
late_window: mode bmc
late_window: depth 64
late_window: expect fail

[engines]
smtbmc yices

[script]
prove: read_slang --top gs_tcm_dtcm_fv gs_pkg.sv gs_scrub_if.sv gs_window_if.sv gs_tcm_if.sv gs_tmr_reg.sv gs_secded_enc.sv gs_secded_dec.sv gs_scrub_lane.sv gs_lsu_dtcm.sv gs_tcm_dtcm_props.sv gs_tcm_dtcm_fv.sv
unmarked_window: read_slang --top gs_tcm_dtcm_fv -D UNMARKED_WINDOW gs_pkg.sv gs_scrub_if.sv gs_window_if.sv gs_tcm_if.sv gs_tmr_reg.sv gs_secded_enc.sv gs_secded_dec.sv gs_scrub_lane.sv gs_lsu_dtcm.sv gs_tcm_dtcm_props.sv gs_tcm_dtcm_fv.sv
late_window: read_slang --top gs_tcm_dtcm_fv -D LATE_WINDOW gs_pkg.sv gs_scrub_if.sv gs_window_if.sv gs_tcm_if.sv gs_tmr_reg.sv gs_secded_enc.sv gs_secded_dec.sv gs_scrub_lane.sv gs_lsu_dtcm.sv gs_tcm_dtcm_props.sv gs_tcm_dtcm_fv.sv
prep -top gs_tcm_dtcm_fv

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
