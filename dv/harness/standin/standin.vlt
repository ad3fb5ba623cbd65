`verilator_config

public_flat_rw -module "gs_standin_ram" -var "mem"
public_flat_rw -module "gs_standin_regfile" -var "word_q"
