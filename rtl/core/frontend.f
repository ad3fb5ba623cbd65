rtl/core/gs_rvc_expand.sv
rtl/core/gs_btb.sv
rtl/core/gs_ras.sv
rtl/core/gs_fe_queue.sv
rtl/core/gs_frontend.sv
rtl/core/gs_frontend_checker.sv
