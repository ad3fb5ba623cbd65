[tasks]
prove
timebase_skips

[options]
prove: mode prove
prove: depth 4
timebase_skips: mode bmc
timebase_skips: depth 6
timebase_skips: expect fail

[engines]
smtbmc yices

[script]
prove: read_slang gs_pkg.sv gs_tmr_reg.sv gs_tt_channel.sv gs_tt_channel_fv.sv --top gs_tt_channel_fv
timebase_skips: read_slang -DTIMEBASE_SKIPS gs_pkg.sv gs_tmr_reg.sv gs_tt_channel.sv gs_tt_channel_fv.sv --top gs_tt_channel_fv
prep -top gs_tt_channel_fv

[files]
rtl/pkg/gs_pkg.sv
rtl/common/gs_tmr_reg.sv
rtl/timebase/gs_tt_channel.sv
dv/formal/timetag/gs_tt_channel_fv.sv
