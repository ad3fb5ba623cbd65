`verilator_config

public_flat_rw -module "gs_tmr_reg" -var "rep_a_q"
public_flat_rw -module "gs_tmr_reg" -var "rep_b_q"
public_flat_rw -module "gs_tmr_reg" -var "rep_c_q"
public_flat_rw -module "fakeram7_2048x39" -var "mem"
public_flat_rw -module "gs_regfile" -var "word_q"
public_flat_rw -module "gs_checkpoint" -var "journal_q"
public_flat_rw -module "gs_checkpoint" -var "bank_q"
