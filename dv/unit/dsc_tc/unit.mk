# =============================================================================
# unit.mk : trace cache testbench
# =============================================================================

dsc_tc_BUILD   := build/unit/dsc_tc
dsc_tc_SEEDS   ?= 1 2
dsc_tc_VFLAGS  := --binary --timing --assert --x-initial unique -Wno-fatal -O2 \
                  --build-jobs 0 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
                  --top-module tb_dsc_tc -Mdir $(dsc_tc_BUILD)/obj
dsc_tc_SOURCES := rtl/pkg/dsc_pkg.sv dv/unit/dsc_tb_pkg.sv \
                  rtl/if/dsc_line_if.sv rtl/if/dsc_fill_if.sv rtl/if/dsc_flush_if.sv \
                  rtl/if/dsc_resolve_if.sv rtl/if/dsc_ctrl_if.sv rtl/if/dsc_event_if.sv \
                  rtl/lib/dsc_ram.sv rtl/lib/dsc_clock_gate.sv \
                  rtl/fe/dsc_tc.sv rtl/fe/dsc_tc_chk.sv \
                  rtl/fe/dsc_tc_cover.sv \
                  dv/unit/dsc_tc/tb_dsc_tc.sv

ifeq ($(COVERAGE),1)
dsc_tc_VFLAGS  += $(COVERAGE_VFLAGS)
endif

.PHONY: test-dsc_tc build-dsc_tc
build-dsc_tc:
	@mkdir -p $(dsc_tc_BUILD)
	verilator $(dsc_tc_VFLAGS) $(dsc_tc_SOURCES) > $(dsc_tc_BUILD)/build.log 2>&1 \
	  || (tail -30 $(dsc_tc_BUILD)/build.log; exit 1)

test-dsc_tc: build-dsc_tc
	@set -e; for seed in $(dsc_tc_SEEDS); do \
	  (cd $(dsc_tc_BUILD) && ./obj/Vtb_dsc_tc +verilator+rand+reset+2 +seed=$$seed \
	    $(call coverage_file,unit/dsc_tc_$$seed)); \
	done
