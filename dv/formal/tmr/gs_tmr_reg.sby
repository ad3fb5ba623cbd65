[tasks]
prove
bmc
double_upset


[options]
prove: mode prove
bmc: mode bmc
bmc: depth 24
double_upset: mode bmc
double_upset: depth 8
double_upset: expect fail

[engines]
smtbmc yices

[script]
read_slang gs_pkg.sv gs_tmr_reg.sv --top gs_tmr_reg -G WIDTH=3 -G RESET_VALUE=5
prep -top gs_tmr_reg
dffunmap
expose -evert-dff
double_upset: read_verilog -sv -formal -DALLOW_DOUBLE_UPSET gs_tmr_reg_fv.sv
~double_upset: read_verilog -sv -formal gs_tmr_reg_fv.sv
prep -top gs_tmr_reg_fv

[files]
rtl/pkg/gs_pkg.sv
rtl/common/gs_tmr_reg.sv
dv/formal/tmr/gs_tmr_reg_fv.sv
