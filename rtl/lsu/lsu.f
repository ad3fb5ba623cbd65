rtl/lsu/gs_store_buffer.sv
rtl/lsu/gs_store_buffer_checker.sv
rtl/lsu/gs_axi_master.sv
rtl/lsu/gs_dev_master.sv
rtl/lsu/gs_lsu_dtcm.sv
rtl/lsu/gs_lsu_dtcm_checker.sv
rtl/lsu/gs_lsu_report.sv
rtl/lsu/gs_lsu_bus.sv
rtl/lsu/gs_lsu_bus_checker.sv
rtl/lsu/gs_lsu_access.sv
rtl/lsu/gs_lsu.sv
rtl/lsu/gs_lsu_checker.sv
