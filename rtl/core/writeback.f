rtl/core/gs_pmp.sv
rtl/core/gs_csr_counters.sv
rtl/core/gs_pmp_regs.sv
rtl/core/gs_csr.sv
rtl/core/gs_writeback.sv
rtl/core/gs_writeback_checker.sv
