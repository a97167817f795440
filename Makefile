# =============================================================================
# Makefile : lint, elaboration, tests and implementation
# =============================================================================

VARIANT ?= smt2
VARIANTS := smt2 lite

ifneq ($(words $(filter $(VARIANT),$(VARIANTS))),1)
  $(error VARIANT must be one of: $(VARIANTS))
endif

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := all

BUILD := build
NPROC := $(shell nproc)

VERILATOR ?= verilator
SLANG ?= slang

# Verilator models compile through ccache where it is installed, so that the
# mutant copies and the second build reuse every unchanged object
ifneq ($(shell command -v ccache),)
  export OBJCACHE ?= ccache
  export CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache
  export CCACHE_BASEDIR ?= $(CURDIR)
  export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif
# Line, branch and cover-point counts of the shipped RTL, collected by the
# test runs themselves. Each run writes its own file under COVERAGE_DATA.
COVERAGE ?= 0
COVERAGE_VFLAGS := --coverage-line --coverage-user dv/coverage/uncounted.vlt
COVERAGE_DATA = $(abspath $(BUILD)/coverage/$(VARIANT))
coverage_file = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(COVERAGE_DATA)/$(1).dat)

TEST_TIMEOUT ?= 3600
MUTANT_TIMEOUT ?= 900

# =============================================================================
# File lists
# =============================================================================

# Paths in a file list count from its own folder (read with -F)
RTL_DIR := rtl
FLIST := $(RTL_DIR)/dsc_$(VARIANT).f
CHK_FLIST := $(RTL_DIR)/dsc_chk.f
WAIVERS := $(RTL_DIR)/dsc_waivers.vlt $(wildcard $(RTL_DIR)/dsc_waivers_$(VARIANT).vlt)

flist_sources = $(addprefix $(RTL_DIR)/,$(shell awk '{ sub(/\/\/.*/, ""); \
  for (i = 1; i <= NF; i++) if ($$i ~ /\.s?v$$/) print $$i }' $(1)))
module_names = $(basename $(notdir $(filter-out $(RTL_DIR)/pkg/% $(RTL_DIR)/if/%,$(1))))

RTL_FILES := $(call flist_sources,$(FLIST))
PKG_FILES := $(filter $(RTL_DIR)/pkg/%,$(RTL_FILES))
IF_FILES := $(filter $(RTL_DIR)/if/%,$(RTL_FILES))
MODULES := $(call module_names,$(RTL_FILES))

# Checkers, proof checkers and cover modules of the modules that this build holds
CHK_ALL := $(call flist_sources,$(CHK_FLIST))
chk_module = $(patsubst %_cover,%,$(patsubst %_chk,%,$(patsubst %_formal_chk,%,$(basename $(notdir $(1))))))
CHK_FILES := $(foreach file,$(CHK_ALL),$(if $(filter $(call chk_module,$(file)),$(MODULES)),$(file)))

LINT_TOPS := dsc_top
ELAB_TOPS := dsc_top

.PHONY: all lint elab test coverage model formal formal-planted mutants synth pnr clean FORCE
FORCE:

all: lint elab test

# $(call logged,LABEL,LOG,COMMAND): run quietly, show the log on failure
define logged
@mkdir -p $(dir $(2)); \
if { $(3); } > $(2) 2>&1; then echo "PASS  $(1)"; \
else cat $(2); echo "FAIL  $(1)  ($(2))"; exit 1; fi
endef

# =============================================================================
# Lint
# =============================================================================

LINT_DIR := $(BUILD)/lint/$(VARIANT)

# Waivers of both builds, then those of this build alone
SLANG_WAIVERS := $(shell sed -n 's|^// *slang-waiver: *||p' $(WAIVERS))

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall $(WAIVERS)
SLANG_LINT := $(SLANG) --quiet -Werror $(SLANG_WAIVERS)

LINT_CHECKS := $(LINT_DIR)/package.verilator $(LINT_DIR)/interfaces.slang \
  $(foreach top,$(LINT_TOPS),$(LINT_DIR)/$(top).verilator $(LINT_DIR)/$(top).slang)

lint: $(LINT_CHECKS)

$(LINT_DIR)/package.verilator: FORCE
	$(call logged,lint $(VARIANT) package (verilator),$@.log,\
	  $(VERILATOR_LINT) $(PKG_FILES))

$(LINT_DIR)/interfaces.slang: FORCE
	$(call logged,lint $(VARIANT) interfaces (slang),$@.log,\
	  $(SLANG) --quiet -Werror $(SLANG_WAIVERS) --lint-only $(PKG_FILES) $(IF_FILES))

$(LINT_DIR)/%.verilator: FORCE
	$(call logged,lint $(VARIANT) $* (verilator),$@.log,\
	  $(VERILATOR_LINT) --top-module $* -F $(FLIST) $(CHK_FILES))

$(LINT_DIR)/%.slang: FORCE
	$(call logged,lint $(VARIANT) $* (slang),$@.log,\
	  $(SLANG_LINT) --top $* -F $(FLIST) $(CHK_FILES))

# =============================================================================
# Elaboration, synthesis and layout
# =============================================================================

# Tool commands and their rules stand in tools/tools.mk
ELAB_DIR := $(BUILD)/elab/$(VARIANT)
ELAB_CHECKS := $(foreach top,$(ELAB_TOPS),$(ELAB_DIR)/$(top).elab)

elab: $(ELAB_CHECKS)

include tools/tools.mk

# =============================================================================
# Tests
# =============================================================================

# Each dv/unit/<unit>/unit.mk defines test-<unit>, and build-<unit> for the
# build alone. dv/harness/harness.mk appends its suites to TOP_TESTS for the
# builds that it supports. Fragments may append further names to EXTRA_TESTS.
# Every path in a fragment counts from the repository, so that mutant copies
# build on their own.
TEST_DIR := $(BUILD)/test/$(VARIANT)
KNOWN_ISSUES := dv/known_issues.txt

UNIT_FRAGMENTS := $(sort $(wildcard dv/unit/*/unit.mk))
UNIT_FOLDERS := $(patsubst dv/unit/%/unit.mk,%,$(UNIT_FRAGMENTS))
unit_module = $(if $(filter dsc_%,$(1)),$(1),dsc_$(1))

TOP_TESTS :=
EXTRA_TESTS :=

include $(UNIT_FRAGMENTS)

ifneq ($(wildcard dv/harness/harness.mk),)
  include dv/harness/harness.mk
else ifneq ($(wildcard dv/harness),)
  TOP_TESTS := test-harness
test-harness:
	@echo "dv/harness holds no harness.mk, so its suites cannot run"; exit 1
endif

# Gate-level runs of the synthesized netlist, outside make test
ifneq ($(wildcard dv/harness/harness.mk),)
  include dv/gate/gate.mk
endif

# The unit testbenches and the harness's own tests do not depend on the build,
# so they run with the full build only, and the lite build runs its top level
ifeq ($(VARIANT),smt2)
  UNIT_TESTS := $(foreach unit,$(UNIT_FOLDERS),test-$(unit))
else
  UNIT_TESTS :=
  EXTRA_TESTS :=
  TOP_TESTS := $(filter-out $(BUILD_FREE_TESTS),$(TOP_TESTS))
endif
TESTS := $(strip $(UNIT_TESTS) $(TOP_TESTS) $(EXTRA_TESTS))

# Scheduling. With COVERAGE=1 the suites of PLAIN_SUITES run on the plain
# model and the others on the instrumented one. Each model's suites run in a
# lane that builds the model and then starts them longest first. The unit
# testbenches run in a lane of their own, UNIT_JOBS at a time, at the suites'
# priority, because at a lower one the instrumented builds of the coverage run
# starved behind the suites and timed out.
UNIT_JOBS ?= 4
FIRST_TESTS := $(TOP_LONG_SUITES) test-rename_tb test-dsc_rat test-sched_tb test-dsc_sched
LANE_TESTS := $(UNIT_TESTS) $(EXTRA_TESTS)
MODEL_TESTS := $(filter-out $(HARNESS_SUITES) $(LANE_TESTS),$(TESTS))
PLAIN_RUNS := $(if $(filter 1,$(COVERAGE)),$(filter $(PLAIN_SUITES),$(MODEL_TESTS)))
in_order = $(foreach name,$(FIRST_TESTS),$(filter $(name),$(1))) $(filter-out $(FIRST_TESTS),$(1))
result_files = $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(call in_order,$(1))))
model_flag = $(if $(filter $(1),$(PLAIN_RUNS)),0,$(if $(filter 1,$(COVERAGE)),1,0))
model_tests = $(foreach test,$(MODEL_TESTS),$(if $(filter $(1),$(call model_flag,$(test))),$(test)))
MODEL_FLAGS := $(sort $(foreach test,$(MODEL_TESTS),$(call model_flag,$(test))))

TEST_RESULTS := $(foreach flag,$(MODEL_FLAGS),$(TEST_DIR)/model-$(flag).lane) \
  $(if $(strip $(LANE_TESTS)),$(TEST_DIR)/unit.lane) \
  $(call result_files,$(filter-out $(MODEL_TESTS) $(LANE_TESTS),$(TESTS)))

test: FORCE
	@rm -rf $(TEST_DIR) $(if $(filter 1,$(COVERAGE)),$(COVERAGE_DATA))
	@mkdir -p $(TEST_DIR) $(if $(filter 1,$(COVERAGE)),$(COVERAGE_DATA)/unit $(COVERAGE_DATA)/top)
	@echo "Tests of $(VARIANT): $(words $(TESTS))$(if $(filter 1,$(COVERAGE)), with coverage$(if $(PLAIN_RUNS), but for $(words $(PLAIN_RUNS)) suites on the plain model))"
	@$(if $(strip $(TESTS)),$(MAKE) --no-print-directory $(TEST_RESULTS),true)
	@status=0; scripts/test_summary.sh $(TEST_DIR) $(KNOWN_ISSUES) $(TESTS) || status=1; \
	  $(if $(filter 1,$(COVERAGE)),echo "$(TESTS)" > $(COVERAGE_DATA)/tests.done;) exit $$status

# A model that fails to build fails each of its suites, which try again.
# model-1 is the instrumented model and model-0 the plain one.
$(TEST_DIR)/model-%.built:
	@start=$$(date +%s); TIMEFORMAT='%U %S'; \
	{ time timeout $(TEST_TIMEOUT) $(MAKE) --no-print-directory top-locked-build COVERAGE=$* \
	  > $(TEST_DIR)/model-$*.log 2>&1; } 2> $(TEST_DIR)/model-$*.cpu; \
	status=$$?; seconds=$$(( $$(date +%s) - start )); cpu=$(call cpu_seconds,$(TEST_DIR)/model-$*.cpu); \
	if [ $$status -eq 0 ]; then note="built"; else note="not built, exit $$status"; fi; \
	printf 'model %-40s %5d s %6d CPU s  %s\n' "obj_$(VARIANT)$(if $(filter 1,$*),_coverage)/Vdsc_top" \
	  "$$seconds" "$$cpu" "$$note"
	@touch $@

$(foreach test,$(MODEL_TESTS),$(eval $(TEST_DIR)/$(test).result: | $(TEST_DIR)/model-$(call model_flag,$(test)).built))

# make starts a goal that waited for its model only after every goal listed
# behind it, which left the longest suites to the end of the run, so a lane's
# suites are goals of a make of their own that starts once the model is built
$(TEST_DIR)/model-%.lane: FORCE
	@$(MAKE) --no-print-directory $(TEST_DIR)/model-$*.built
	@$(MAKE) --no-print-directory $(call result_files,$(call model_tests,$*))

$(TEST_DIR)/unit.lane: FORCE
	@$(MAKE) --no-print-directory -j $(UNIT_JOBS) $(call result_files,$(LANE_TESTS))

# A test that times out or fails to build fails. The CPU time is that of the
# test and every process that it waited for.
cpu_seconds = $$(awk '{ printf "%d", $$1 + $$2 + 0.5 }' $(1))

$(TEST_DIR)/%.result: FORCE
	@mkdir -p $(@D)
	@start=$$(date +%s); TIMEFORMAT='%U %S'; \
	{ time timeout $(TEST_TIMEOUT) $(MAKE) --no-print-directory $* $(if $(filter $*,$(PLAIN_RUNS)),COVERAGE=0) \
	  > $(TEST_DIR)/$*.log 2>&1; } 2> $(TEST_DIR)/$*.cpu; \
	status=$$?; seconds=$$(( $$(date +%s) - start )); cpu=$(call cpu_seconds,$(TEST_DIR)/$*.cpu); \
	if [ $$status -eq 0 ]; then result=PASS; note=""; \
	elif [ $$status -eq 124 ]; then result=FAIL; note="time-out after $(TEST_TIMEOUT) s"; \
	else result=FAIL; note="exit $$status"; fi; \
	echo "$$result" > $@; \
	printf '%-5s %-40s %5d s %6d CPU s  %s\n' "$$result" "$*" "$$seconds" "$$cpu" "$$note"

# =============================================================================
# Coverage
# =============================================================================

# The report merges the data of the last instrumented make test of each
# build, and runs those tests first where a build has none
COVERAGE_REPORT := $(BUILD)/coverage/report
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_PLAN := doc/verification.rst

coverage: $(foreach variant,$(VARIANTS),$(BUILD)/coverage/$(variant)/tests.done)
	@scripts/coverage_report.py --out $(COVERAGE_REPORT) --exclusions $(COVERAGE_EXCLUSIONS) \
	  --plan $(COVERAGE_PLAN) --known $(KNOWN_ISSUES) \
	  $(foreach variant,$(VARIANTS),--data $(variant)=$(BUILD)/coverage/$(variant))

$(BUILD)/coverage/%/tests.done:
	-$(MAKE) --no-print-directory test VARIANT=$* COVERAGE=1
	@test -f $@ || { echo "FAIL  coverage: the $* tests left no coverage data"; exit 1; }

# =============================================================================
# Models, proofs and mutants
# =============================================================================

ifneq ($(wildcard dv/model/model.mk),)
  include dv/model/model.mk
else
model:
	@echo "dv/model/model.mk is missing, so no model can run"; exit 1
endif

ifneq ($(wildcard dv/formal/formal.mk),)
  include dv/formal/formal.mk
else
formal formal-planted:
	@echo "dv/formal/formal.mk is missing, so no proof can run"; exit 1
endif

mutants: FORCE
	@dv/mutants/run.sh dv/mutants/table.tsv $(BUILD)/mutants $(VARIANT) $(MUTANT_TIMEOUT)

# =============================================================================
# Housekeeping
# =============================================================================

clean:
	rm -rf $(BUILD) $(foreach variant,$(VARIANTS),obj_$(variant) obj_$(variant)_coverage obj_gate_$(variant))
