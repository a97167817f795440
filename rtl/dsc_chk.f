// =============================================================================
// dsc_chk.f : bound checker modules
// =============================================================================

rob/dsc_rob_chk.sv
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
sched/dsc_replay_chk.sv
sched/dsc_backend_chk.sv
fe/dsc_tc_chk.sv
fe/dsc_tfill_chk.sv
fe/dsc_tsel_chk.sv
