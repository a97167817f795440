# =============================================================================
# unit.mk : dsc_free unit test
# =============================================================================

dsc_free_BUILD   := build/unit/dsc_free
dsc_free_SEEDS   ?= 1 2 3
dsc_free_VFLAGS  := --binary -j 8 --timing --assert --x-initial unique -Wno-fatal \
                    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
                    --top-module tb_dsc_free -Mdir $(dsc_free_BUILD)/obj
dsc_free_SOURCES := rtl/pkg/dsc_pkg.sv dv/unit/dsc_tb_pkg.sv \
                    rtl/if/dsc_alloc_if.sv rtl/if/dsc_avail_if.sv rtl/if/dsc_flush_if.sv \
                    rtl/if/dsc_head_if.sv rtl/if/dsc_release_if.sv \
                    rtl/rename/dsc_free_list.sv rtl/rename/dsc_free.sv \
                    rtl/rename/dsc_free_chk.sv \
                    rtl/rename/dsc_free_cover.sv \
                    rtl/rename/dsc_rename_formal_chk.sv \
                    rtl/rename/dsc_free_formal_chk.sv \
                    dv/unit/dsc_free/tb_dsc_free.sv

ifeq ($(COVERAGE),1)
dsc_free_VFLAGS  += $(COVERAGE_VFLAGS)
endif

# Loops rolled, which shortens the compile far more than it slows the seeds
dsc_free_VFLAGS  += --unroll-count 1 --unroll-stmts 1

.PHONY: build-dsc_free test-dsc_free
build-dsc_free:
	@mkdir -p $(dsc_free_BUILD)
	verilator $(dsc_free_VFLAGS) $(dsc_free_SOURCES) > $(dsc_free_BUILD)/build.log 2>&1 \
	  || (tail -30 $(dsc_free_BUILD)/build.log; exit 1)

test-dsc_free: build-dsc_free
	@set -e; for seed in $(dsc_free_SEEDS); do \
	  (cd $(dsc_free_BUILD) && ./obj/Vtb_dsc_free +verilator+rand+reset+2 +seed=$$seed \
	    $(call coverage_file,unit/dsc_free_$$seed)); \
	done
