rtl/pkg/gs_pkg.sv
rtl/if/gs_tcm_if.sv
rtl/if/gs_fetch_if.sv
rtl/if/gs_fe_ctrl_if.sv
rtl/if/gs_pipe_if.sv
rtl/if/gs_issue_if.sv
rtl/if/gs_wb_if.sv
rtl/if/gs_fwd_if.sv
rtl/if/gs_rf_if.sv
rtl/if/gs_pmp_if.sv
rtl/if/gs_lsu_if.sv
rtl/if/gs_ckpt_if.sv
rtl/if/gs_axi_if.sv
rtl/if/gs_apb_if.sv
rtl/if/gs_dev_if.sv
rtl/if/gs_timer_if.sv
rtl/if/gs_scrub_if.sv
rtl/if/gs_safety_if.sv
rtl/if/gs_window_if.sv
rtl/if/gs_trace_if.sv
rtl/common/gs_tmr_reg.sv
rtl/common/gs_prefix_adder.sv
rtl/common/gs_branch_select.sv
rtl/common/gs_target_equal.sv
rtl/common/gs_tmr_flags.sv
rtl/common/gs_secded_enc.sv
rtl/common/gs_secded_dec.sv
rtl/common/gs_sync.sv
rtl/common/gs_tcm.sv
