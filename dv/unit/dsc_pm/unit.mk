# =============================================================================
# unit.mk : power manager unit test
# =============================================================================

dsc_pm_build := build/unit/dsc_pm
dsc_pm_seeds := 1 2 3
dsc_pm_sources := \
	rtl/dsc_waivers.vlt \
	rtl/pkg/dsc_pkg.sv \
	$(sort $(wildcard rtl/if/dsc_*_if.sv)) \
	rtl/pm/dsc_pm.sv \
	rtl/pm/dsc_pm_chk.sv \
	rtl/pm/dsc_pm_cover.sv \
	dv/unit/dsc_pm/tb_dsc_pm.sv
dsc_pm_flags := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module tb_dsc_pm --build-jobs 2 \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	$(if $(filter 1,$(COVERAGE)),$(COVERAGE_VFLAGS))

.PHONY: build-dsc_pm test-dsc_pm
build-dsc_pm:
	@rm -rf $(dsc_pm_build)/obj && mkdir -p $(dsc_pm_build)
	verilator $(dsc_pm_flags) -Mdir $(dsc_pm_build)/obj -o tb_dsc_pm $(dsc_pm_sources) \
		> $(dsc_pm_build)/build.log 2>&1 || (tail -40 $(dsc_pm_build)/build.log; exit 1)

test-dsc_pm: build-dsc_pm
	@for seed in $(dsc_pm_seeds); do \
		$(dsc_pm_build)/obj/tb_dsc_pm +verilator+rand+reset+2 +verilator+seed+$$seed \
			$(call coverage_file,unit/dsc_pm_$$seed) \
			> $(dsc_pm_build)/run_$$seed.log 2>&1; status=$$?; \
		grep -E "^(PASS|FAIL)" $(dsc_pm_build)/run_$$seed.log || echo "FAIL tb_dsc_pm: no result (seed $$seed)"; \
		if [ $$status -ne 0 ] || ! grep -q "^PASS" $(dsc_pm_build)/run_$$seed.log; then \
			tail -20 $(dsc_pm_build)/run_$$seed.log; exit 1; fi; \
	done
