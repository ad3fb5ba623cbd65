# The file list comes from the environment so that a planted copy can be read
set files $::env(CONE_FILES)

yosys read_verilog -lib syn/fakeram7_2048x39_bb.v
yosys read_slang --top gs_subsystem -f $files
yosys hierarchy -check -top gs_subsystem
yosys proc
yosys flatten

# LOCAL DEVICE PORT CUT
# Requests reach the timebase only as stores and loads that have committed,
# so the request nets become free inputs here. Purging merges every alias of
# a net, so a cone holds one name per net and no consumer's name.
yosys cutpoint w:dev.req_valid w:dev.req_write w:dev.req_addr w:dev.req_wdata w:dev.req_strb
yosys opt_clean -purge

# TIMEBASE STATE AND ITS INPUT CONE
yosys select -set timebase_flops w:u_timebase.* %ci1 t:\$dff %i
yosys select -assert-min 100 @timebase_flops
yosys select -set cone @timebase_flops %ci*
yosys select -count @timebase_flops

# No flop outside the timebase, and no named net other than the clock, the
# system reset, pps_i, the cut requests and the timebase's own outputs
yosys select -assert-none @cone t:\$dff %i @timebase_flops %d
yosys select -assert-none @cone w:* %i w:u_timebase.* %d w:\$* %d w:clk_i %d w:rst_ni %d w:pps_i %d \
    w:dev.req_* %d w:timebase %d w:timer.mtime %d w:timer.timer_irq %d
yosys select -assert-none @cone w:u_core.* w:*rollback* w:*discard* w:*restore* w:core_rst_n w:safety.* \
    %u %u %u %u %u %i
