# =============================================================================
# unit.mk : rename block testbench against the serial rename model
# =============================================================================

rename_tb_build   := build/unit/rename_tb
rename_tb_seeds   ?= 1 4
rename_tb_sources := \
	rtl/pkg/dsc_pkg.sv \
	rtl/pkg/dsc_ckpt_pkg.sv \
	dv/unit/dsc_tb_pkg.sv \
	$(sort $(wildcard rtl/if/dsc_*_if.sv)) \
	$(sort $(wildcard rtl/lib/*.sv)) \
	$(sort $(filter-out %_chk.sv,$(wildcard rtl/rename/*.sv))) \
	$(sort $(wildcard rtl/rename/*_chk.sv)) \
	dv/unit/rename_tb/rename_model.sv \
	dv/unit/rename_tb/tb_rename.sv
rename_tb_flags   := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module tb_rename --build-jobs 4 --unroll-count 1 --unroll-stmts 1 \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	$(if $(filter 1,$(COVERAGE)),$(COVERAGE_VFLAGS))

.PHONY: build-rename_tb test-rename_tb
build-rename_tb:
	@rm -rf $(rename_tb_build)/obj && mkdir -p $(rename_tb_build)
	verilator $(rename_tb_flags) -Mdir $(rename_tb_build)/obj -o tb_rename $(rename_tb_sources) \
		> $(rename_tb_build)/build.log 2>&1 || (tail -40 $(rename_tb_build)/build.log; exit 1)

# Every seed runs, side by side; the target fails when any of them does
test-rename_tb: build-rename_tb
	@rm -f $(rename_tb_build)/run_*.status; for seed in $(rename_tb_seeds); do \
		(cd $(rename_tb_build) && ./obj/tb_rename +verilator+rand+reset+2 +verilator+seed+$$seed \
			+seed=$$seed $(call coverage_file,unit/rename_tb_$$seed) > run_$$seed.log 2>&1; echo $$? > run_$$seed.status) & \
	done; wait; \
	status=0; for seed in $(rename_tb_seeds); do \
		result=$$(cat $(rename_tb_build)/run_$$seed.status 2>/dev/null || echo 1); \
		grep -E "^(PASS|FAIL)" $(rename_tb_build)/run_$$seed.log || echo "FAIL tb_rename: no result (seed $$seed)"; \
		if [ $$result -ne 0 ] || ! grep -q "^PASS" $(rename_tb_build)/run_$$seed.log; then \
			grep -E "^(ERROR|errors|throughput)" $(rename_tb_build)/run_$$seed.log | head -40; status=1; fi; \
	done; exit $$status
