rtl/ckpt/gs_checkpoint_interval.sv
rtl/ckpt/gs_checkpoint.sv
rtl/ckpt/gs_checkpoint_checker.sv
