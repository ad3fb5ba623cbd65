`verilator_config
// The testbench flips single replicas of voted registers between clock edges.
public_flat_rw -module "gs_tmr_reg" -var "rep_*"
lint_off -rule MULTIDRIVEN -file "*rtl/common/gs_tmr_reg.sv" -match "*rep_*_q*"
// The bench drives whole interfaces and reads only what the safety manager uses.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
