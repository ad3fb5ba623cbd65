[tasks]
prove

[options]
prove: mode prove
prove: depth 6

[engines]
smtbmc yices

[script]
read_slang --top gs_tcm_fv gs_pkg.sv gs_tcm_if.sv gs_tmr_reg.sv fakeram7_2048x39_fv.sv gs_tcm.sv gs_tcm_fv.sv
prep -top gs_tcm_fv

[files]
rtl/pkg/gs_pkg.sv
rtl/if/gs_tcm_if.sv
rtl/common/gs_tmr_reg.sv
rtl/common/gs_tcm.sv
dv/formal/tcm/fakeram7_2048x39_fv.sv
dv/formal/tcm/gs_tcm_fv.sv
