`verilator_config
// The testbench flips single replicas of voted registers between clock edges
// to check that every upset is masked and flagged.
lint_off -rule MULTIDRIVEN -file "*rtl/common/gs_tmr_reg.sv" -match "*rep_*_q*"
// The models index their two-entry and codeword arrays with plain integers.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/scrubber/tb_gs_scrubber.sv"
