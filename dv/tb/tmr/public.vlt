`verilator_config
public_flat_rw -module "gs_tmr_reg" -var "rep_*"
