# =============================================================================
# unit.mk : dispatch, scheduler and replay testbench
# =============================================================================

sched_tb_build   := build/unit/sched_tb
sched_tb_obj     := $(sched_tb_build)/obj$(if $(filter 1,$(COVERAGE)),_coverage)
sched_tb_bin     := $(sched_tb_obj)/tb_sched
sched_tb_sources := \
	rtl/pkg/dsc_pkg.sv \
	$(sort $(wildcard rtl/if/dsc_*_if.sv)) \
	$(sort $(wildcard rtl/lib/*.sv)) \
	$(filter-out %_chk.sv,$(sort $(wildcard rtl/sched/*.sv))) \
	$(sort $(wildcard rtl/sched/*_chk.sv)) \
	dv/unit/sched_tb/tb_sched.sv
sched_tb_flags   := --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module tb_sched --build-jobs 2 \
	--unroll-count 1 --unroll-stmts 1 \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	$(if $(filter 1,$(COVERAGE)),$(COVERAGE_VFLAGS))

# Cases of the main target, and the load-cancel cases as targets of their own
sched_tb_cases   := back_to_back mixed_latency dispatch_bcast hit_clear random squash lsq_lanes fp_divide_pair
sched_tb_pending := cancel_reserved pointer_chase late_wake_seven
sched_tb_seeds   := 1 2 3

# $(call sched_tb_run,CASE,SEED)
sched_tb_run = $(sched_tb_bin) +verilator+rand+reset+2 +verilator+seed+$(2) +seed=$(2) +test=$(1) \
	$(call coverage_file,unit/sched_tb_$(1)_$(2)) \
	> $(sched_tb_build)/$(1)_$(2).log 2>&1; status=$$?; \
	grep -E "^(PASS|FAIL)" $(sched_tb_build)/$(1)_$(2).log || echo "FAIL tb_sched $(1): no result (seed $(2))"; \
	if [ $$status -ne 0 ] || ! grep -q "^PASS" $(sched_tb_build)/$(1)_$(2).log; then \
		grep -m 20 -E "ERROR|%Error" $(sched_tb_build)/$(1)_$(2).log; exit 1; fi

.PHONY: build-sched_tb test-sched_tb $(addprefix test-sched_tb_,$(sched_tb_pending))

build-sched_tb: $(sched_tb_bin)

$(sched_tb_bin): $(sched_tb_sources) dv/unit/sched_tb/unit.mk dv/coverage/uncounted.vlt
	@mkdir -p $(sched_tb_build)
	verilator $(sched_tb_flags) -Mdir $(sched_tb_obj) -o tb_sched $(sched_tb_sources) \
		> $(sched_tb_build)/build.log 2>&1 || (tail -40 $(sched_tb_build)/build.log; exit 1)

# The extra tests run as makes of their own beside this one, so the binary is
# built under a lock and is never relinked while another test runs it
.PHONY: locked-build-sched_tb
locked-build-sched_tb:
	@mkdir -p $(sched_tb_build)
	@flock $(sched_tb_build)/.build.lock $(MAKE) --no-print-directory build-sched_tb

test-sched_tb: locked-build-sched_tb
	@$(foreach case,$(sched_tb_cases),$(foreach seed,$(sched_tb_seeds),$(call sched_tb_run,$(case),$(seed));))

$(addprefix test-sched_tb_,$(sched_tb_pending)): test-sched_tb_%: locked-build-sched_tb
	@$(foreach seed,$(sched_tb_seeds),$(call sched_tb_run,$*,$(seed));)

EXTRA_TESTS += $(addprefix test-sched_tb_,$(sched_tb_pending))
