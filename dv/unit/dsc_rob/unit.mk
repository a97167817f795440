# =============================================================================
# unit.mk : reorder buffer unit test
# =============================================================================

dsc_rob_build := build/unit/dsc_rob
dsc_rob_seeds := 1 2 3
dsc_rob_sources := \
	rtl/dsc_waivers.vlt \
	rtl/pkg/dsc_pkg.sv \
	$(sort $(wildcard rtl/if/dsc_*_if.sv)) \
	rtl/rob/dsc_rob_entry.sv \
	rtl/rob/dsc_rob_flush.sv \
	rtl/rob/dsc_rob_rows.sv \
	rtl/rob/dsc_rob_held.sv \
	rtl/rob/dsc_rob_commit.sv \
	rtl/rob/dsc_rob_exc.sv \
	rtl/rob/dsc_rob_map.sv \
	rtl/rob/dsc_rob_walk.sv \
	rtl/rob/dsc_rob.sv \
	rtl/rob/dsc_rob_chk.sv \
	rtl/rob/dsc_rob_cover.sv \
	rtl/rob/dsc_rob_formal_chk.sv \
	dv/unit/dsc_rob/tb_dsc_rob.sv
dsc_rob_flags := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module tb_dsc_rob --build-jobs 2 \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	$(if $(filter 1,$(COVERAGE)),$(COVERAGE_VFLAGS))

.PHONY: build-dsc_rob test-dsc_rob
build-dsc_rob:
	@rm -rf $(dsc_rob_build)/obj && mkdir -p $(dsc_rob_build)
	verilator $(dsc_rob_flags) -Mdir $(dsc_rob_build)/obj -o tb_dsc_rob $(dsc_rob_sources) \
		> $(dsc_rob_build)/build.log 2>&1 || (tail -40 $(dsc_rob_build)/build.log; exit 1)

test-dsc_rob: build-dsc_rob
	@for seed in $(dsc_rob_seeds); do \
		$(dsc_rob_build)/obj/tb_dsc_rob +verilator+rand+reset+2 +verilator+seed+$$seed \
			$(call coverage_file,unit/dsc_rob_$$seed) \
			> $(dsc_rob_build)/run_$$seed.log 2>&1; status=$$?; \
		grep -E "^(PASS|FAIL)" $(dsc_rob_build)/run_$$seed.log || echo "FAIL tb_dsc_rob: no result (seed $$seed)"; \
		if [ $$status -ne 0 ] || ! grep -q "^PASS" $(dsc_rob_build)/run_$$seed.log; then \
			tail -20 $(dsc_rob_build)/run_$$seed.log; exit 1; fi; \
	done
