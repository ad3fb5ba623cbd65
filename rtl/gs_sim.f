-f rtl/gs_subsystem.f
rtl/sim/fakeram7_2048x39.sv
