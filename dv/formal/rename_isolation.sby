[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D DSC_SMALL -D DSC_FORMAL -D DSC_PROOF_ISOLATION --top dsc_rename_fv rtl/pkg/dsc_pkg.sv dsc_fv_pkg.sv rtl/if/dsc_alloc_if.sv rtl/if/dsc_avail_if.sv rtl/if/dsc_bundle_if.sv rtl/if/dsc_ckpt_if.sv rtl/if/dsc_event_if.sv rtl/if/dsc_flush_if.sv rtl/if/dsc_head_if.sv rtl/if/dsc_release_if.sv rtl/if/dsc_rename_if.sv rtl/if/dsc_resolve_if.sv rtl/if/dsc_walk_if.sv rtl/rename/dsc_free_list.sv rtl/rename/dsc_free.sv rtl/rename/dsc_rat.sv rtl/rename/dsc_ckpt.sv rtl/rename/dsc_rename.sv rtl/rename/dsc_rename_formal_chk.sv rtl/rename/dsc_rat_formal_chk.sv rtl/rename/dsc_free_formal_chk.sv rtl/rename/dsc_ckpt_formal_chk.sv dsc_rename_fv.sv
prep -top dsc_rename_fv
splitcells
opt_clean
opt_dff -sat
opt_clean

[files]
rtl rtl
dsc_rename_fv.sv dv/formal/dsc_rename_fv.sv
dsc_fv_pkg.sv dv/formal/dsc_fv_pkg.sv
