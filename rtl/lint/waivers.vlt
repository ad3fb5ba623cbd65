`verilator_config
// Inputs owned by units that are not built yet: the timebase takes pps_i,
// the safety manager takes APB, the error reports and the flags.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/gs_subsystem.sv" -match "*pps_i*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/gs_subsystem.sv" -match "*core_event*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/gs_subsystem.sv" -match "*stage_flag*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/gs_subsystem.sv" -match "*unit_flag*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/gs_subsystem.sv" -match "*stores_idle*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/gs_subsystem.sv" -match "*_err*"
// Package constants serve every unit and the software header; not every
// build uses all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gs_pkg.sv"
// The AXI master uses one ID and single beats, and bit 1 of a response
// alone tells an error, so these response fields are not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gs_axi_if.sv" -match "*'bid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gs_axi_if.sv" -match "*'rid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gs_axi_if.sv" -match "*'rlast'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gs_axi_if.sv" -match "*'bresp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gs_axi_if.sv" -match "*'rresp'*"
