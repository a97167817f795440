# =============================================================================
# unit.mk : trace build testbench
# =============================================================================

dsc_tfill_BUILD   := build/unit/dsc_tfill
dsc_tfill_SEEDS   ?= 1 2
dsc_tfill_VFLAGS  := --binary --timing --assert --x-initial unique -Wno-fatal -O2 \
                  --build-jobs 0 --output-split 4000 --output-split-cfuncs 4000 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
                  --top-module tb_dsc_tfill -Mdir $(dsc_tfill_BUILD)/obj
dsc_tfill_SOURCES := rtl/pkg/dsc_pkg.sv dv/unit/dsc_tb_pkg.sv \
                  rtl/if/dsc_capture_if.sv rtl/if/dsc_commit_if.sv rtl/if/dsc_flush_if.sv \
                  rtl/if/dsc_resolve_if.sv rtl/if/dsc_ctrl_if.sv rtl/if/dsc_fill_if.sv \
                  rtl/lib/dsc_clock_gate.sv \
                  rtl/fe/dsc_tfill_buffer.sv rtl/fe/dsc_tfill_encode.sv rtl/fe/dsc_tfill.sv \
                  rtl/fe/dsc_tfill_chk.sv \
                  dv/unit/dsc_tfill/tb_dsc_tfill.sv

ifeq ($(COVERAGE),1)
dsc_tfill_VFLAGS  += $(COVERAGE_VFLAGS)
endif

# Loops rolled, which shortens the compile far more than it slows the seeds
dsc_tfill_VFLAGS  += --unroll-count 1 --unroll-stmts 1

.PHONY: test-dsc_tfill build-dsc_tfill
build-dsc_tfill:
	@mkdir -p $(dsc_tfill_BUILD)
	verilator $(dsc_tfill_VFLAGS) $(dsc_tfill_SOURCES) > $(dsc_tfill_BUILD)/build.log 2>&1 \
	  || (tail -30 $(dsc_tfill_BUILD)/build.log; exit 1)

test-dsc_tfill: build-dsc_tfill
	@set -e; for seed in $(dsc_tfill_SEEDS); do \
	  (cd $(dsc_tfill_BUILD) && ./obj/Vtb_dsc_tfill +verilator+rand+reset+2 +seed=$$seed \
	    $(call coverage_file,unit/dsc_tfill_$$seed)); \
	done
