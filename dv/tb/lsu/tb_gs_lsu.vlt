`verilator_config
// The testbench flips single replicas of voted registers between clock edges
// to check that every upset is masked and flagged.
lint_off -rule MULTIDRIVEN -file "*rtl/common/gs_tmr_reg.sv" -match "*rep_*_q*"
// The bench instantiates whole interfaces and uses only the load-store side.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
