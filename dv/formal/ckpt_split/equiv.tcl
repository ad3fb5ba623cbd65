set common {
  rtl/pkg/gs_pkg.sv rtl/if/gs_rf_if.sv rtl/if/gs_ckpt_if.sv rtl/common/gs_tmr_reg.sv
  rtl/common/gs_secded_enc.sv rtl/common/gs_secded_dec.sv
}
set options {--top gs_checkpoint --allow-toplevel-iface-ports --no-implicit-memories}
set moved {
  open_seq open_count owed_close closed closed_seq closed_dev capture pending_snapshot
  committed_snapshot
}

# Arrays are read as one register per word, so that every flop has a name
proc prepare {name files} {
  yosys read_slang {*}$::common {*}$files {*}$::options
  yosys hierarchy -top gs_checkpoint
  yosys proc
  yosys flatten
  yosys opt_clean
  yosys rename gs_checkpoint $name
}

# GOLD AND GATE
prepare gold $::env(CKPT_SPLIT_GOLD_FILE)
yosys design -stash gold

prepare gate {rtl/ckpt/gs_checkpoint_interval.sv rtl/ckpt/gs_checkpoint.sv}

# Replicas of the moved registers get back their names from before the split
yosys cd gate
foreach register $moved {
  foreach replica {a b c} {
    yosys rename u_interval.u_${register}_q.rep_${replica}_q u_${register}_q.rep_${replica}_q
  }
}
yosys cd ..
yosys design -stash gate

# PROOF
yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate
yosys equiv_make gold gate equiv
yosys hierarchy -top equiv
yosys equiv_simple
yosys equiv_induct
yosys equiv_status -assert
