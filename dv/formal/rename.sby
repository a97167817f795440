[tasks]
isolation
serial
partition
walk

[options]
isolation: mode prove
isolation: depth 4
serial: mode bmc
serial: depth 8
partition: mode bmc
partition: depth 10
walk: mode cover
walk: depth 10

[engines]
isolation: smtbmc yices
serial: smtbmc bitwuzla
partition: smtbmc bitwuzla
walk: smtbmc bitwuzla

[script]
isolation: read_slang -D DSC_PROOF_ISOLATION -D DSC_SMALL -D DSC_FORMAL --top dsc_rename_fv -f files.f
serial: read_slang -D DSC_PROOF_SERIAL -D DSC_SMALL -D DSC_FORMAL --top dsc_rename_fv -f files.f
partition: read_slang -D DSC_PROOF_PARTITION -D DSC_SMALL -D DSC_FORMAL --top dsc_rename_fv -f files.f
walk: read_slang -D DSC_PROOF_PARTITION -D DSC_SMALL -D DSC_FORMAL --top dsc_rename_fv -f files.f
prep -top dsc_rename_fv
splitcells
opt_clean
opt_dff -sat
opt_clean

[file files.f]
rtl/pkg/dsc_pkg.sv
rtl/pkg/dsc_ckpt_pkg.sv
dsc_fv_pkg.sv
rtl/if/dsc_alloc_if.sv
rtl/if/dsc_avail_if.sv
rtl/if/dsc_bundle_if.sv
rtl/if/dsc_ckpt_if.sv
rtl/if/dsc_event_if.sv
rtl/if/dsc_flush_if.sv
rtl/if/dsc_head_if.sv
rtl/if/dsc_release_if.sv
rtl/if/dsc_rename_if.sv
rtl/if/dsc_resolve_if.sv
rtl/if/dsc_walk_if.sv
rtl/rename/dsc_free_list.sv
rtl/rename/dsc_free.sv
rtl/rename/dsc_rat.sv
rtl/rename/dsc_ckpt_walk.sv
rtl/rename/dsc_ckpt_merge.sv
rtl/rename/dsc_ckpt.sv
rtl/rename/dsc_rename.sv
rtl/rob/dsc_rob_map.sv
rtl/rename/dsc_rename_formal_chk.sv
rtl/rename/dsc_rat_formal_chk.sv
rtl/rename/dsc_free_formal_chk.sv
rtl/rename/dsc_ckpt_formal_chk.sv
dsc_rename_fv.sv

[files]
rtl rtl
dsc_rename_fv.sv dv/formal/dsc_rename_fv.sv
dsc_fv_pkg.sv dv/formal/dsc_fv_pkg.sv
