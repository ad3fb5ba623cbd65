`verilator_config

// The harness clears shadow_valid_q of one register to switch its checker off
// after an upset of two replicas of one bit, which defeats the vote on purpose.
public_flat_rw -module "gs_tmr_reg_checker" -var "shadow_valid_q"
