rtl/pkg/gs_pkg.sv
rtl/if/gs_trace_if.sv
dv/harness/standin/gs_standin_rvc.sv
dv/harness/standin/gs_tmr_reg.sv
dv/harness/standin/gs_standin_ram.sv
dv/harness/standin/gs_standin_tcm.sv
dv/harness/standin/gs_standin_regfile.sv
dv/harness/standin/gs_core.sv
dv/harness/standin/gs_subsystem.sv
