# =============================================================================
# unit.mk : dispatch testbench
# =============================================================================

dsc_disp_build   := build/unit/dsc_disp
dsc_disp_seeds   := 1 2
dsc_disp_sources := \
	rtl/dsc_waivers.vlt \
	rtl/pkg/dsc_pkg.sv \
	$(sort $(wildcard rtl/if/dsc_*_if.sv)) \
	rtl/sched/dsc_disp_ready.sv \
	rtl/sched/dsc_disp.sv \
	rtl/sched/dsc_disp_chk.sv \
	rtl/sched/dsc_disp_cover.sv \
	dv/unit/dsc_disp/tb_dsc_disp.sv
dsc_disp_flags   := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module tb_dsc_disp --build-jobs 4 \
	--unroll-count 1 --unroll-stmts 1 \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	$(if $(filter 1,$(COVERAGE)),$(COVERAGE_VFLAGS))

.PHONY: build-dsc_disp test-dsc_disp
build-dsc_disp:
	@rm -rf $(dsc_disp_build)/obj && mkdir -p $(dsc_disp_build)
	verilator $(dsc_disp_flags) -Mdir $(dsc_disp_build)/obj -o tb_dsc_disp $(dsc_disp_sources) \
		> $(dsc_disp_build)/build.log 2>&1 || (tail -40 $(dsc_disp_build)/build.log; exit 1)

test-dsc_disp: build-dsc_disp
	@for seed in $(dsc_disp_seeds); do \
		$(dsc_disp_build)/obj/tb_dsc_disp +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
			$(call coverage_file,unit/dsc_disp_$$seed) \
			> $(dsc_disp_build)/run_$$seed.log 2>&1; status=$$?; \
		grep -E "^(PASS|FAIL)" $(dsc_disp_build)/run_$$seed.log || echo "FAIL tb_dsc_disp: no result (seed $$seed)"; \
		if [ $$status -ne 0 ] || ! grep -q "^PASS" $(dsc_disp_build)/run_$$seed.log; then \
			tail -20 $(dsc_disp_build)/run_$$seed.log; exit 1; fi; \
	done
