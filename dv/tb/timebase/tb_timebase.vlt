`verilator_config
// The testbench flips single replicas of voted registers between clock edges,
// and splits the synchronizer chains the way a change in their aperture does.
public_flat_rw -module "gs_tmr_reg" -var "rep_*"
public_flat_rw -module "gs_sync" -var "meta_q"
public_flat_rw -module "gs_sync" -var "sync_q"
lint_off -rule MULTIDRIVEN -file "*rtl/common/gs_tmr_reg.sv" -match "*rep_*_q*"
lint_off -rule MULTIDRIVEN -file "*rtl/common/gs_sync.sv" -match "*_q*"
// The bench instantiates whole interfaces and drives them from procedures.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
