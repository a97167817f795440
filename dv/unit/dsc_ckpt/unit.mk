# =============================================================================
# unit.mk : dsc_ckpt unit test
# =============================================================================

dsc_ckpt_BUILD   := build/unit/dsc_ckpt
dsc_ckpt_SEEDS   ?= 1 2 3
dsc_ckpt_VFLAGS  := --binary -j 8 --timing --assert --x-initial unique -Wno-fatal \
                    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
                    --top-module tb_dsc_ckpt -Mdir $(dsc_ckpt_BUILD)/obj
dsc_ckpt_SOURCES := rtl/pkg/dsc_pkg.sv rtl/pkg/dsc_ckpt_pkg.sv dv/unit/dsc_tb_pkg.sv \
                    rtl/if/dsc_bundle_if.sv rtl/if/dsc_ckpt_if.sv rtl/if/dsc_event_if.sv \
                    rtl/if/dsc_flush_if.sv rtl/if/dsc_head_if.sv rtl/if/dsc_resolve_if.sv \
                    rtl/if/dsc_walk_if.sv \
                    rtl/rename/dsc_ckpt_walk.sv \
                    rtl/rename/dsc_ckpt_merge.sv \
                    rtl/rename/dsc_ckpt.sv \
                    rtl/rename/dsc_ckpt_chk.sv \
                    rtl/rename/dsc_ckpt_cover.sv \
                    rtl/rename/dsc_rename_formal_chk.sv \
                    rtl/rename/dsc_ckpt_formal_chk.sv \
                    dv/unit/dsc_ckpt/tb_dsc_ckpt.sv

ifeq ($(COVERAGE),1)
dsc_ckpt_VFLAGS  += $(COVERAGE_VFLAGS)
endif

# Loops rolled, which shortens the compile far more than it slows the seeds
dsc_ckpt_VFLAGS  += --unroll-count 1 --unroll-stmts 1

.PHONY: build-dsc_ckpt test-dsc_ckpt
build-dsc_ckpt:
	@mkdir -p $(dsc_ckpt_BUILD)
	verilator $(dsc_ckpt_VFLAGS) $(dsc_ckpt_SOURCES) > $(dsc_ckpt_BUILD)/build.log 2>&1 \
	  || (tail -30 $(dsc_ckpt_BUILD)/build.log; exit 1)

test-dsc_ckpt: build-dsc_ckpt
	@set -e; for seed in $(dsc_ckpt_SEEDS); do \
	  (cd $(dsc_ckpt_BUILD) && ./obj/Vtb_dsc_ckpt +verilator+rand+reset+2 +seed=$$seed \
	    $(call coverage_file,unit/dsc_ckpt_$$seed)); \
	done
