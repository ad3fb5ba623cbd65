rtl/core/gs_pmp.sv
