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
// Units linted alone
// =============================================================================

// A unit linted as its own top leaves the far side of each interface open.
// These waivers are dropped once dsc_top is linted.
lint_off -rule UNDRIVEN -file "*/if/dsc_*_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/if/dsc_*_if.sv"
