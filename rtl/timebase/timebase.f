rtl/timebase/gs_tt_channel.sv
rtl/timebase/gs_timebase_regs.sv
rtl/timebase/gs_timebase.sv
rtl/timebase/gs_timebase_checker.sv
