// =============================================================================
// dsc_smt2.f : full two-thread build
// =============================================================================

// Package and interfaces
pkg/dsc_pkg.sv
pkg/dsc_ckpt_pkg.sv
if/dsc_alloc_if.sv
if/dsc_avail_if.sv
if/dsc_bundle_if.sv
if/dsc_capture_if.sv
if/dsc_ckpt_if.sv
if/dsc_commit_if.sv
if/dsc_ctrl_if.sv
if/dsc_event_if.sv
if/dsc_fill_if.sv
if/dsc_flush_if.sv
if/dsc_head_if.sv
if/dsc_line_if.sv
if/dsc_poison_if.sv
if/dsc_release_if.sv
if/dsc_rename_if.sv
if/dsc_resolve_if.sv
if/dsc_rob_if.sv
if/dsc_sched_if.sv
if/dsc_wake_if.sv
if/dsc_walk_if.sv

// Library wrappers
lib/dsc_ram.sv
lib/dsc_clock_gate.sv

// Units
rob/dsc_rob_entry.sv
rob/dsc_rob_flush.sv
rob/dsc_rob_rows.sv
rob/dsc_rob_held.sv
rob/dsc_rob_commit.sv
rob/dsc_rob_exc.sv
rob/dsc_rob_map.sv
rob/dsc_rob_walk.sv
rob/dsc_rob.sv
pm/dsc_pm.sv
rename/dsc_free_list.sv
rename/dsc_free.sv
rename/dsc_rat.sv
rename/dsc_ckpt_walk.sv
rename/dsc_ckpt_merge.sv
rename/dsc_ckpt.sv
rename/dsc_rename.sv
sched/dsc_disp_ready.sv
sched/dsc_disp.sv
sched/dsc_sched_port.sv
sched/dsc_sched_slot.sv
sched/dsc_sched_operand.sv
sched/dsc_sched_state.sv
sched/dsc_sched_select.sv
sched/dsc_sched_bank.sv
sched/dsc_sched.sv
sched/dsc_replay_throttle.sv
sched/dsc_replay.sv
sched/dsc_backend.sv
fe/dsc_tc.sv
fe/dsc_tfill_buffer.sv
fe/dsc_tfill_encode.sv
fe/dsc_tfill.sv
fe/dsc_tsel_queue.sv
fe/dsc_tsel_reserve.sv
fe/dsc_tsel.sv


// Top level
top/dsc_top.sv
