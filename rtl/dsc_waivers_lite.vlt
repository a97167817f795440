// =============================================================================
// dsc_waivers_lite.vlt : lint waivers of the lite build alone
// =============================================================================

`verilator_config

// The lite build has no trace cache or fill unit, so the trace-path
// interfaces lose their far side: the queue's room and block ends, the
// captured uops, the fill port, the commit lanes that the fill unit reads and
// the trace-path enable
lint_off -rule UNUSEDSIGNAL -file "*/if/dsc_line_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/if/dsc_capture_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/if/dsc_fill_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/if/dsc_commit_if.sv" -match "*lane*"
lint_off -rule UNUSEDSIGNAL -file "*/if/dsc_commit_if.sv" -match "*thread*"
lint_off -rule UNUSEDSIGNAL -file "*/if/dsc_ctrl_if.sv" -match "*trace_en*"

// The repair checks that read thread select's room view exist in the smt2
// build alone, so the lite build leaves their view widths unread
lint_off -rule UNUSEDPARAM -file "*/top/dsc_top_chk.sv" -match "*SelectChecks*"
lint_off -rule UNUSEDPARAM -file "*/top/dsc_top_chk.sv" -match "*IntBanks*"
