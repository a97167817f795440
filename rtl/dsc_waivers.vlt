// =============================================================================
// dsc_waivers.vlt : lint waivers with their reasons
// =============================================================================

`verilator_config

// Package constants also serve the proofs and the register header, so no
// build reads every one of them
lint_off -rule UNUSEDPARAM -file "*/pkg/dsc_pkg.sv"

// A waiver for slang stands on a line of its own, as the comment
// "slang-waiver: OPTION" below its reason.

// =============================================================================
// Whole design
// =============================================================================

// The walk is not yet built: its request and response fields are driven but
// not read
lint_off -rule UNUSEDSIGNAL -file "*/if/dsc_walk_if.sv"

// Signals carried on an interface for which no unit is yet a reader: the
// trap report on the commit interface (the fill unit drops blocks on the
// flush instead), the ROB's copy of the oldest age (the scheduler reads the
// copy on the flush interface), and the decode hysteresis (the power manager
// uses its own register)
lint_off -rule UNUSEDSIGNAL -file "*/if/dsc_commit_if.sv" -match "*trap*"
lint_off -rule UNUSEDSIGNAL -file "*/if/dsc_rob_if.sv" -match "*head_*"
lint_off -rule UNUSEDSIGNAL -file "*/if/dsc_ctrl_if.sv" -match "*decode_*"

// The lite build has no trace cache or fill unit, so the trace-path
// interfaces lose their far side there: the queue's room and block ends, the
// captured uops, the fill port, the commit lanes (read by no other unit but
// the counters) and the trace-path enable
lint_off -rule UNUSEDSIGNAL -file "*/if/dsc_line_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/if/dsc_capture_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/if/dsc_fill_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/if/dsc_commit_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/if/dsc_ctrl_if.sv" -match "*trace_en*"

// Dispatch does not yet read the mispredicted branch's ROB id, so it opens a
// new row after a partial flush instead of filling the cut row
lint_off -rule UNUSEDSIGNAL -file "*/if/dsc_flush_if.sv" -match "*branch_id*"

// =============================================================================
// Units linted alone
// =============================================================================

// A unit linted as its own top leaves the far side of each interface open.
// These waivers are dropped once dsc_top is linted.
lint_off -rule UNDRIVEN -file "*/if/dsc_*_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/if/dsc_*_if.sv"
