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
// Units not built yet: the safety manager reads APB, the scrubber reads its
// TCM slots, and the local-device stand-in answers without decoding.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gs_apb_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gs_scrub_if.sv" -match "*'rdata'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gs_dev_if.sv" -match "*'req_*"
// The commit trace is read only by the bound testbench monitors.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gs_trace_if.sv"
// The front end repairs only the return stack pointer from a redirect and
// trains the BTB without the meta bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gs_fe_ctrl_if.sv" -match "*bp_meta*"
