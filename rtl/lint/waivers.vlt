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
