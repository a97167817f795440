# =============================================================================
# unit.mk : reorder buffer testbench
# =============================================================================

rob_tb_build   := build/unit/rob_tb
rob_tb_obj     := $(rob_tb_build)/obj$(if $(filter 1,$(COVERAGE)),_coverage)
rob_tb_bin     := $(rob_tb_obj)/tb_rob
rob_tb_sources := \
	rtl/pkg/dsc_pkg.sv \
	$(sort $(wildcard rtl/if/dsc_*_if.sv)) \
	$(sort $(wildcard rtl/lib/*.sv)) \
	$(filter-out %_chk.sv,$(sort $(wildcard rtl/rob/*.sv))) \
	$(sort $(wildcard rtl/rob/*_chk.sv)) \
	dv/unit/rob_tb/tb_rob.sv
rob_tb_flags   := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module tb_rob --build-jobs 2 \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	$(if $(filter 1,$(COVERAGE)),$(COVERAGE_VFLAGS))

# Cases that must pass, and cases that wait on the design
rob_tb_cases   := random_predicted trap_positions release_bypass serializing full_occupancy poison_drop reset_mid
rob_tb_pending := random mispredict_repair partial_flush walk
rob_tb_seeds   := 1 2 3

# $(call rob_tb_run,CASE,SEED)
rob_tb_run = $(rob_tb_bin) +verilator+rand+reset+2 +verilator+seed+$(2) +seed=$(2) +test=$(1) \
	$(call coverage_file,unit/rob_tb_$(1)_$(2)) \
	> $(rob_tb_build)/$(1)_$(2).log 2>&1; status=$$?; \
	grep -E "^(PASS|FAIL)" $(rob_tb_build)/$(1)_$(2).log || echo "FAIL tb_rob $(1): no result (seed $(2))"; \
	if [ $$status -ne 0 ] || ! grep -q "^PASS" $(rob_tb_build)/$(1)_$(2).log; then \
		grep -m 20 -E "ERROR|%Error" $(rob_tb_build)/$(1)_$(2).log; exit 1; fi

.PHONY: build-rob_tb test-rob_tb $(addprefix test-rob_tb_,$(rob_tb_pending))

build-rob_tb: $(rob_tb_bin)

$(rob_tb_bin): $(rob_tb_sources) dv/unit/rob_tb/unit.mk
	@mkdir -p $(rob_tb_build)
	verilator $(rob_tb_flags) -Mdir $(rob_tb_obj) -o tb_rob $(rob_tb_sources) \
		> $(rob_tb_build)/build.log 2>&1 || (tail -40 $(rob_tb_build)/build.log; exit 1)

# The extra tests run as makes of their own beside this one, so the binary is
# built under a lock and is never relinked while another test runs it
.PHONY: locked-build-rob_tb
locked-build-rob_tb:
	@mkdir -p $(rob_tb_build)
	@flock $(rob_tb_build)/.build.lock $(MAKE) --no-print-directory build-rob_tb

test-rob_tb: locked-build-rob_tb
	@$(foreach case,$(rob_tb_cases),$(foreach seed,$(rob_tb_seeds),$(call rob_tb_run,$(case),$(seed));))

$(addprefix test-rob_tb_,$(rob_tb_pending)): test-rob_tb_%: locked-build-rob_tb
	@$(foreach seed,$(rob_tb_seeds),$(call rob_tb_run,$*,$(seed));)

EXTRA_TESTS += $(addprefix test-rob_tb_,$(rob_tb_pending))
