rtl/core/gs_alu.sv
rtl/core/gs_mul.sv
rtl/core/gs_div.sv
rtl/core/gs_execute.sv
rtl/core/gs_execute_checker.sv
