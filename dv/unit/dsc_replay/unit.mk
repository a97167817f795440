# =============================================================================
# unit.mk : replay testbench
# =============================================================================

dsc_replay_build   := build/unit/dsc_replay
dsc_replay_seeds   := 1 2 3
dsc_replay_sources := \
	rtl/dsc_waivers.vlt \
	rtl/pkg/dsc_pkg.sv \
	$(sort $(wildcard rtl/if/dsc_*_if.sv)) \
	rtl/sched/dsc_replay_throttle.sv \
	rtl/sched/dsc_replay.sv \
	rtl/sched/dsc_replay_chk.sv \
	rtl/sched/dsc_replay_cover.sv \
	dv/unit/dsc_replay/tb_dsc_replay.sv
dsc_replay_flags   := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module tb_dsc_replay --build-jobs 4 \
	--unroll-count 1 --unroll-stmts 1 \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	$(if $(filter 1,$(COVERAGE)),$(COVERAGE_VFLAGS))

.PHONY: build-dsc_replay test-dsc_replay
build-dsc_replay:
	@rm -rf $(dsc_replay_build)/obj && mkdir -p $(dsc_replay_build)
	verilator $(dsc_replay_flags) -Mdir $(dsc_replay_build)/obj -o tb_dsc_replay $(dsc_replay_sources) \
		> $(dsc_replay_build)/build.log 2>&1 || (tail -40 $(dsc_replay_build)/build.log; exit 1)

test-dsc_replay: build-dsc_replay
	@for seed in $(dsc_replay_seeds); do \
		$(dsc_replay_build)/obj/tb_dsc_replay +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
			$(call coverage_file,unit/dsc_replay_$$seed) \
			> $(dsc_replay_build)/run_$$seed.log 2>&1; status=$$?; \
		grep -E "^(PASS|FAIL)" $(dsc_replay_build)/run_$$seed.log || echo "FAIL tb_dsc_replay: no result (seed $$seed)"; \
		if [ $$status -ne 0 ] || ! grep -q "^PASS" $(dsc_replay_build)/run_$$seed.log; then \
			tail -20 $(dsc_replay_build)/run_$$seed.log; exit 1; fi; \
	done
