[tasks]
buffer4
buffer2
buffer_overrun
buffer2_overrun
bus
bus_stray_reset

[options]
buffer4: mode bmc
buffer4: depth 7
buffer2: mode bmc
buffer2: depth 10
buffer_overrun: mode bmc
buffer_overrun: depth 7
buffer_overrun: expect fail
buffer2_overrun: mode bmc
buffer2_overrun: depth 10
buffer2_overrun: expect fail
bus: mode bmc
bus: depth 11
bus_stray_reset: mode bmc
bus_stray_reset: depth 11
bus_stray_reset: expect fail

[engines]
smtbmc yices

[script]
buffer4: read_slang gs_pkg.sv gs_tmr_reg.sv gs_store_buffer.sv gs_store_buffer_fv.sv --top gs_store_buffer_fv -G DEPTH=4
buffer2: read_slang gs_pkg.sv gs_tmr_reg.sv gs_store_buffer.sv gs_store_buffer_fv.sv --top gs_store_buffer_fv -G DEPTH=2
buffer_overrun: read_slang -DPUSH_WHEN_FULL gs_pkg.sv gs_tmr_reg.sv gs_store_buffer.sv gs_store_buffer_fv.sv --top gs_store_buffer_fv -G DEPTH=4
buffer4: prep -top gs_store_buffer_fv
buffer2: prep -top gs_store_buffer_fv
buffer_overrun: prep -top gs_store_buffer_fv
buffer2_overrun: read_slang -DPUSH_WHEN_FULL gs_pkg.sv gs_tmr_reg.sv gs_store_buffer.sv gs_store_buffer_fv.sv --top gs_store_buffer_fv -G DEPTH=2
buffer2_overrun: prep -top gs_store_buffer_fv
bus: read_slang gs_pkg.sv gs_axi_if.sv gs_dev_if.sv gs_tmr_reg.sv gs_store_buffer.sv gs_axi_master.sv gs_dev_master.sv gs_lsu_report.sv gs_lsu_bus.sv gs_lsu_bus_fv.sv --top gs_lsu_bus_fv
bus_stray_reset: read_slang -DSTRAY_RESET gs_pkg.sv gs_axi_if.sv gs_dev_if.sv gs_tmr_reg.sv gs_store_buffer.sv gs_axi_master.sv gs_dev_master.sv gs_lsu_report.sv gs_lsu_bus.sv gs_lsu_bus_fv.sv --top gs_lsu_bus_fv
bus: prep -top gs_lsu_bus_fv
bus_stray_reset: prep -top gs_lsu_bus_fv

[files]
rtl/pkg/gs_pkg.sv
rtl/if/gs_axi_if.sv
rtl/if/gs_dev_if.sv
rtl/common/gs_tmr_reg.sv
rtl/lsu/gs_store_buffer.sv
rtl/lsu/gs_axi_master.sv
rtl/lsu/gs_dev_master.sv
rtl/lsu/gs_lsu_report.sv
rtl/lsu/gs_lsu_bus.sv
dv/formal/lsu/gs_store_buffer_fv.sv
dv/formal/lsu/gs_lsu_bus_fv.sv
