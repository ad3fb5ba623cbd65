[tasks]
bmc
unstable_transfer

[options]
bmc: mode bmc
bmc: depth 32
unstable_transfer: mode bmc
unstable_transfer: depth 6
unstable_transfer: expect fail

[engines]
smtbmc yices

[script]
bmc: read_slang gs_pkg.sv gs_apb_if.sv gs_window_if.sv gs_tmr_reg.sv gs_safety_apb.sv gs_safety_apb_fv.sv --top gs_safety_apb_fv
unstable_transfer: read_slang -DUNSTABLE_TRANSFER gs_pkg.sv gs_apb_if.sv gs_window_if.sv gs_tmr_reg.sv gs_safety_apb.sv gs_safety_apb_fv.sv --top gs_safety_apb_fv
prep -top gs_safety_apb_fv

[files]
rtl/pkg/gs_pkg.sv
rtl/if/gs_apb_if.sv
rtl/if/gs_window_if.sv
rtl/common/gs_tmr_reg.sv
rtl/safety/gs_safety_apb.sv
dv/formal/safety/gs_safety_apb_fv.sv
