`verilator_config
// The execute testbench flips voted register replicas by hierarchical
// assignment, which Verilator reports as a second driver of each replica.
public_flat_rw -module "gs_tmr_reg" -var "rep_*"
lint_off -rule MULTIDRIVEN -file "*rtl/common/gs_tmr_reg.sv" -match "*rep_*"
