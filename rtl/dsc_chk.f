// =============================================================================
// dsc_chk.f : bound checker and cover modules
// =============================================================================

rob/dsc_rob_chk.sv
rob/dsc_rob_formal_chk.sv
pm/dsc_pm_chk.sv
rename/dsc_free_chk.sv
rename/dsc_rat_chk.sv
rename/dsc_ckpt_chk.sv
rename/dsc_rename_formal_chk.sv
rename/dsc_rat_formal_chk.sv
rename/dsc_free_formal_chk.sv
rename/dsc_ckpt_formal_chk.sv
sched/dsc_disp_chk.sv
sched/dsc_sched_bank_chk.sv
sched/dsc_sched_chk.sv
sched/dsc_sched_formal_chk.sv
sched/dsc_replay_chk.sv
sched/dsc_backend_chk.sv
fe/dsc_tc_chk.sv
fe/dsc_tfill_chk.sv
fe/dsc_tsel_chk.sv
top/dsc_top_chk.sv

// Cover modules
top/dsc_top_cover.sv
pm/dsc_pm_cover.sv
rob/dsc_rob_cover.sv
rename/dsc_free_cover.sv
rename/dsc_rat_cover.sv
rename/dsc_ckpt_cover.sv
sched/dsc_disp_cover.sv
sched/dsc_sched_bank_cover.sv
sched/dsc_replay_cover.sv
fe/dsc_tc_cover.sv
fe/dsc_tsel_cover.sv
fe/dsc_tsel_queue_cover.sv
