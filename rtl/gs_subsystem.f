-f rtl/gs_common.f
-f rtl/core/frontend.f
-f rtl/core/decode.f
-f rtl/core/execute.f
-f rtl/core/writeback.f
-f rtl/lsu/lsu.f
-f rtl/ckpt/checkpoint.f
-f rtl/timebase/timebase.f
-f rtl/scrub/scrub.f
-f rtl/safety/safety.f
rtl/core/gs_pipe_ctrl.sv
rtl/core/gs_core.sv
rtl/core/gs_core_checker.sv
rtl/top/gs_subsystem.sv
