`verilator_config
// The testbench flips single replicas of the BTB entries between clock edges.
lint_off -rule MULTIDRIVEN -file "*rtl/common/gs_tmr_reg.sv" -match "*rep_*_q*"
