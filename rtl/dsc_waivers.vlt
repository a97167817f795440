// =============================================================================
// dsc_waivers.vlt : lint waivers of both builds with their reasons
// =============================================================================

`verilator_config

// Package constants also serve the proofs and the register header, so no
// build reads every one of them
lint_off -rule UNUSEDPARAM -file "*/pkg/dsc_pkg.sv"

// A waiver for slang stands on a line of its own, as the comment
// "slang-waiver: OPTION" below its reason.

// The trap report is driven on the commit interface as well as on the top's
// trap port, and no unit reads the interface's copy
lint_off -rule UNUSEDSIGNAL -file "*/if/dsc_commit_if.sv" -match "*trap*"

// The ROB's oldest age on the dispatch interface is checked by the ROB
// testbench alone, because the scheduler reads its copy on the flush interface
lint_off -rule UNUSEDSIGNAL -file "*/if/dsc_rob_if.sv" -match "*head_*"

// The power manager drives the decode enable port itself and applies its own
// hysteresis register, so the control interface's copies have no reader
lint_off -rule UNUSEDSIGNAL -file "*/if/dsc_ctrl_if.sv" -match "*decode_*"

// No unit reads the mispredicted branch's ROB id on the flush interface,
// because dispatch returns a cut row once the head passes it; the ROB's unit
// test checks the field
lint_off -rule UNUSEDSIGNAL -file "*/if/dsc_flush_if.sv" -match "*branch_id*"

// The simulator declares a covergroup's option, type_option and bin counts as
// members that a cover module never reads
lint_off -rule UNUSEDSIGNAL -file "*_cover.sv" -match "*: '__Vint'"
lint_off -rule UNUSEDSIGNAL -file "*_cover.sv" -match "*: 'option'"
lint_off -rule UNUSEDSIGNAL -file "*_cover.sv" -match "*: 'type_option'"
lint_off -rule UNUSEDSIGNAL -file "*_cover.sv" -match "*: 'covered_bins'"
lint_off -rule UNUSEDSIGNAL -file "*_cover.sv" -match "*: 'total_bins'"
lint_off -rule UNUSEDSIGNAL -file "*_cover.sv" -match "*: 'name'"
