# Protected bits of the RTL: every replica A bit of every gs_tmr_reg
read_verilog -lib syn/fakeram7_2048x39_bb.v
read_slang -D SYNTHESIS --ignore-assertions --top gs_subsystem -f rtl/gs_subsystem.f
hierarchy -top gs_subsystem
proc
flatten
splitnets
