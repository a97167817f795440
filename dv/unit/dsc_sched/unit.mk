# =============================================================================
# unit.mk : scheduler testbench
# =============================================================================

dsc_sched_build   := build/unit/dsc_sched
dsc_sched_seeds   := 1 2
dsc_sched_sources := \
	rtl/dsc_waivers.vlt \
	rtl/pkg/dsc_pkg.sv \
	$(sort $(wildcard rtl/if/dsc_*_if.sv)) \
	rtl/lib/dsc_clock_gate.sv \
	rtl/sched/dsc_sched_port.sv \
	rtl/sched/dsc_sched_slot.sv \
	rtl/sched/dsc_sched_operand.sv \
	rtl/sched/dsc_sched_state.sv \
	rtl/sched/dsc_sched_select.sv \
	rtl/sched/dsc_sched_bank.sv \
	rtl/sched/dsc_sched.sv \
	rtl/sched/dsc_sched_bank_chk.sv \
	rtl/sched/dsc_sched_chk.sv \
	rtl/sched/dsc_sched_bank_cover.sv \
	rtl/sched/dsc_sched_formal_chk.sv \
	dv/unit/dsc_sched/tb_dsc_sched.sv
dsc_sched_flags   := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module tb_dsc_sched --build-jobs 4 --unroll-count 1 --unroll-stmts 1 \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	$(if $(filter 1,$(COVERAGE)),$(COVERAGE_VFLAGS))

.PHONY: build-dsc_sched test-dsc_sched
build-dsc_sched:
	@rm -rf $(dsc_sched_build)/obj && mkdir -p $(dsc_sched_build)
	verilator $(dsc_sched_flags) -Mdir $(dsc_sched_build)/obj -o tb_dsc_sched $(dsc_sched_sources) \
		> $(dsc_sched_build)/build.log 2>&1 || (tail -40 $(dsc_sched_build)/build.log; exit 1)

test-dsc_sched: build-dsc_sched
	@for seed in $(dsc_sched_seeds); do \
		$(dsc_sched_build)/obj/tb_dsc_sched +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
			$(call coverage_file,unit/dsc_sched_$$seed) \
			> $(dsc_sched_build)/run_$$seed.log 2>&1; status=$$?; \
		grep -E "^(PASS|FAIL)" $(dsc_sched_build)/run_$$seed.log || echo "FAIL tb_dsc_sched: no result (seed $$seed)"; \
		if [ $$status -ne 0 ] || ! grep -q "^PASS" $(dsc_sched_build)/run_$$seed.log; then \
			tail -20 $(dsc_sched_build)/run_$$seed.log; exit 1; fi; \
	done
