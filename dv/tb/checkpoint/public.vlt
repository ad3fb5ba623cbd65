`verilator_config

public_flat_rw -module "gs_checkpoint" -var "journal_q"
public_flat_rw -module "gs_checkpoint" -var "bank_q"
