# Structural checks on the whole design: no latch, loop, undriven or multiply driven net.
read_verilog -lib syn/fakeram7_2048x39_bb.v
read_slang --top gs_subsystem -f rtl/gs_subsystem.f
hierarchy -check -top gs_subsystem
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
