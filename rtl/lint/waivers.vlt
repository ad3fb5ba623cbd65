`verilator_config
// The per-stage disagreement flags are read by the testbench monitors only,
// the safety manager counts per unit.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/gs_subsystem.sv" -match "*stage_flag*"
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
// The safety manager ignores pprot, every register is open to every access type.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gs_apb_if.sv" -match "*'pprot'*"
// The commit trace is read only by the bound testbench monitors.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gs_trace_if.sv"
// The front end repairs only the return stack pointer from a redirect and
// trains the BTB without the meta bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gs_fe_ctrl_if.sv" -match "*bp_meta*"
