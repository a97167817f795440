# =============================================================================
# unit.mk : rename testbench against the serial-rename model
# =============================================================================

dsc_rat_BUILD   := build/unit/dsc_rat
dsc_rat_SEEDS   ?= 1 2 3
dsc_rat_VFLAGS  := --binary -j 8 --timing --assert --x-initial unique -Wno-fatal \
                   -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
                   --top-module tb_dsc_rat -Mdir $(dsc_rat_BUILD)/obj
dsc_rat_SOURCES := rtl/pkg/dsc_pkg.sv rtl/pkg/dsc_ckpt_pkg.sv dv/unit/dsc_tb_pkg.sv \
                   rtl/if/dsc_alloc_if.sv rtl/if/dsc_avail_if.sv rtl/if/dsc_bundle_if.sv \
                   rtl/if/dsc_ckpt_if.sv rtl/if/dsc_event_if.sv rtl/if/dsc_flush_if.sv \
                   rtl/if/dsc_head_if.sv rtl/if/dsc_release_if.sv rtl/if/dsc_rename_if.sv \
                   rtl/if/dsc_resolve_if.sv rtl/if/dsc_walk_if.sv \
                   rtl/rename/dsc_free_list.sv rtl/rename/dsc_free.sv rtl/rename/dsc_rat.sv \
                   rtl/rename/dsc_ckpt_walk.sv rtl/rename/dsc_ckpt_merge.sv \
                   rtl/rename/dsc_ckpt.sv rtl/rename/dsc_rename.sv \
                   rtl/rename/dsc_free_chk.sv rtl/rename/dsc_rat_chk.sv rtl/rename/dsc_ckpt_chk.sv \
                   rtl/rename/dsc_free_cover.sv rtl/rename/dsc_rat_cover.sv rtl/rename/dsc_ckpt_cover.sv \
                   rtl/rename/dsc_rename_formal_chk.sv rtl/rename/dsc_free_formal_chk.sv \
                   rtl/rename/dsc_rat_formal_chk.sv rtl/rename/dsc_ckpt_formal_chk.sv \
                   dv/unit/dsc_rat/tb_dsc_rat.sv

ifeq ($(COVERAGE),1)
dsc_rat_VFLAGS  += $(COVERAGE_VFLAGS)
endif

# Loops rolled, which shortens the compile far more than it slows the seeds
dsc_rat_VFLAGS  += --unroll-count 1 --unroll-stmts 1

.PHONY: build-dsc_rat test-dsc_rat
build-dsc_rat:
	@mkdir -p $(dsc_rat_BUILD)
	verilator $(dsc_rat_VFLAGS) $(dsc_rat_SOURCES) > $(dsc_rat_BUILD)/build.log 2>&1 \
	  || (tail -30 $(dsc_rat_BUILD)/build.log; exit 1)

test-dsc_rat: build-dsc_rat
	@set -e; for seed in $(dsc_rat_SEEDS); do \
	  (cd $(dsc_rat_BUILD) && ./obj/Vtb_dsc_rat +verilator+rand+reset+2 +seed=$$seed \
	    $(call coverage_file,unit/dsc_rat_$$seed)); \
	done
