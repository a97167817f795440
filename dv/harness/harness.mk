# =============================================================================
# harness.mk : test programs, harness library and its standalone tests
# =============================================================================

HARNESS_DIR     ?= dv/harness
CASES_DIR       ?= dv/tests/cases
HARNESS_BUILD   ?= build/harness
HARNESS_PROGS   ?= $(HARNESS_BUILD)/prog
HARNESS_VENV    ?= build/venv
SPIKE           ?= $(HARNESS_VENV)/bin/spike

# ---------------------------------------------------------------------------
# Test programs
# ---------------------------------------------------------------------------

RISCV_PREFIX    ?= riscv64-unknown-elf-
RISCV_CC        := $(RISCV_PREFIX)gcc
RISCV_CFLAGS    := -march=rv64gc -mabi=lp64d -mcmodel=medany -O2 -g \
                   -ffreestanding -fno-builtin -fno-common -Wall -Wextra \
                   -I$(CASES_DIR)
RISCV_LDFLAGS   := -nostdlib -nostartfiles -static -T $(CASES_DIR)/link.ld \
                   -Wl,--no-warn-rwx-segments
RISCV_CRT0      := $(CASES_DIR)/crt0.S
RISCV_COMMON    := $(RISCV_CRT0) $(CASES_DIR)/link.ld $(CASES_DIR)/test.h $(CASES_DIR)/rate_check.h

LOOP_BODIES     := 5 9 13 16 24
C_PROGRAMS      := qsort sha fp branchy chase longmix
ASM_PROGRAMS    := trap fencei rvc farjump branch3 indirect chains shadow trapmid firstexit asid fencefill robfill \
                   repairloop aluchain wrongfill flushfill latemix tagfill bankfill
BRANCHY_STEPS   := 700 1000
LONGMIX_ROUNDS  := 1 3
REPAIR_PASSES   := 3000
CHASE_PASSES    := 8 16
SHADOW_LOOPS    := 150
HARNESS_ELFS    := $(addprefix $(HARNESS_PROGS)/,$(addsuffix .elf,$(C_PROGRAMS) $(ASM_PROGRAMS))) \
                   $(foreach body,$(LOOP_BODIES),$(HARNESS_PROGS)/loop$(body).elf) \
                   $(foreach steps,$(BRANCHY_STEPS),$(HARNESS_PROGS)/branchy-$(steps).elf) \
                   $(foreach rounds,$(LONGMIX_ROUNDS),$(HARNESS_PROGS)/longmix-$(rounds).elf) \
                   $(foreach passes,$(REPAIR_PASSES),$(HARNESS_PROGS)/repairloop-$(passes).elf) \
                   $(foreach passes,$(CHASE_PASSES),$(HARNESS_PROGS)/chase-$(passes).elf) \
                   $(foreach loops,$(SHADOW_LOOPS),$(HARNESS_PROGS)/shadow-$(loops).elf) \
                   $(HARNESS_PROGS)/flushfill-short.elf

$(HARNESS_PROGS)/%.elf: $(CASES_DIR)/%.c $(RISCV_COMMON)
	@mkdir -p $(@D)
	$(RISCV_CC) $(RISCV_CFLAGS) $(RISCV_LDFLAGS) $(RISCV_CRT0) $< -o $@ -lgcc

$(HARNESS_PROGS)/%.elf: $(CASES_DIR)/%.S $(RISCV_COMMON)
	@mkdir -p $(@D)
	$(RISCV_CC) $(RISCV_CFLAGS) $(RISCV_LDFLAGS) $(RISCV_CRT0) $< -o $@

$(HARNESS_PROGS)/loop%.elf: $(CASES_DIR)/loop.S $(RISCV_COMMON)
	@mkdir -p $(@D)
	$(RISCV_CC) $(RISCV_CFLAGS) -DBODY=$* $(RISCV_LDFLAGS) $(RISCV_CRT0) $< -o $@

# Shorter runs of the same programs, for the suites that hold resolutions back
# or replay most loads, the length set by one define
# $(call short_program,PROGRAM,SOURCE,DEFINE,LIBRARIES)
define short_program
$(HARNESS_PROGS)/$(1)-%.elf: $(CASES_DIR)/$(2) $(RISCV_COMMON)
	@mkdir -p $$(@D)
	$(RISCV_CC) $(RISCV_CFLAGS) -D$(3)=$$* $(RISCV_LDFLAGS) $(RISCV_CRT0) $$< -o $$@ $(4)
endef

$(eval $(call short_program,branchy,branchy.c,STEPS,-lgcc))
$(eval $(call short_program,longmix,longmix.c,ROUNDS,-lgcc))
$(eval $(call short_program,repairloop,repairloop.S,PASSES))
$(eval $(call short_program,chase,chase.c,NUM_PASSES,-lgcc))
$(eval $(call short_program,shadow,shadow.S,ITERATIONS))

# The shorter flush run also takes longer steps, so that the two threads'
# steps drift apart
$(HARNESS_PROGS)/flushfill-short.elf: $(CASES_DIR)/flushfill.S $(RISCV_COMMON)
	@mkdir -p $(@D)
	$(RISCV_CC) $(RISCV_CFLAGS) -DPASSES=16 -DSTEP_DELAY=3 $(RISCV_LDFLAGS) $(RISCV_CRT0) $< -o $@

.PHONY: harness-progs
harness-progs: $(HARNESS_ELFS)

# ---------------------------------------------------------------------------
# Spike
# ---------------------------------------------------------------------------

# The venv is made with a Python that the wheels of spike serve
$(SPIKE):
	SPIKE_PYTHON=$$(scripts/spike_python.sh) && $$SPIKE_PYTHON -m venv $(HARNESS_VENV)
	$(HARNESS_VENV)/bin/pip install --quiet spike

.PHONY: harness-spike
harness-spike: $(SPIKE)

# ---------------------------------------------------------------------------
# Harness library
# ---------------------------------------------------------------------------

HARNESS_CXX      ?= g++
HARNESS_CXXFLAGS := -std=c++17 -O2 -g -Wall -Wextra -I$(HARNESS_DIR) -MMD -MP
HARNESS_SOURCES  := dsc_uop.cpp rv_float.cpp rv_decode.cpp rv_exec.cpp rv_iss.cpp \
                    sparse_memory.cpp elf_loader.cpp spike_log.cpp thread_program.cpp
HARNESS_OBJECTS  := $(addprefix $(HARNESS_BUILD)/obj/,$(HARNESS_SOURCES:.cpp=.o))
HARNESS_LIB      := $(HARNESS_BUILD)/libdsc_harness.a

$(HARNESS_BUILD)/obj/%.o: $(HARNESS_DIR)/%.cpp
	@mkdir -p $(@D)
	$(HARNESS_CXX) $(HARNESS_CXXFLAGS) -c $< -o $@

$(HARNESS_LIB): $(HARNESS_OBJECTS)
	rm -f $@
	ar rcs $@ $^

.PHONY: harness-lib
harness-lib: $(HARNESS_LIB)

# ---------------------------------------------------------------------------
# Standalone tests
# ---------------------------------------------------------------------------

HARNESS_TESTS    := test_decode test_exec test_float test_spike_log test_iss_spike
HARNESS_TEST_BINS := $(addprefix $(HARNESS_BUILD)/,$(HARNESS_TESTS))

# The host FPU is the reference in test_float, so its rounding mode must be honoured.
$(HARNESS_BUILD)/test_float: HARNESS_TEST_FLAGS := -frounding-math

$(HARNESS_BUILD)/test_%: $(HARNESS_DIR)/tests/test_%.cpp $(HARNESS_LIB)
	$(HARNESS_CXX) $(HARNESS_CXXFLAGS) $(HARNESS_TEST_FLAGS) $< $(HARNESS_LIB) -o $@

# uop layout against the package, through a Verilator model of a probe module
PROBE_DIR        := $(HARNESS_BUILD)/probe
PROBE_BIN        := $(PROBE_DIR)/test_uop_layout
PROBE_SOURCES    := rtl/pkg/dsc_pkg.sv $(HARNESS_DIR)/tests/dsc_uop_probe.sv

# The probe reads a handful of the package's parameters, so unused ones are waived.
$(PROBE_BIN): $(PROBE_SOURCES) $(HARNESS_DIR)/tests/test_uop_layout.cpp $(HARNESS_DIR)/dsc_uop.cpp $(HARNESS_DIR)/dsc_uop.h
	verilator --cc --exe --build -j 2 -Wall -Wno-UNUSEDPARAM -Mdir $(PROBE_DIR) --top-module dsc_uop_probe \
	  -CFLAGS "-std=c++17 -O1 -I$(abspath $(HARNESS_DIR))" -o test_uop_layout $(PROBE_SOURCES) \
	  $(abspath $(HARNESS_DIR)/tests/test_uop_layout.cpp) $(abspath $(HARNESS_DIR)/dsc_uop.cpp) > $(PROBE_DIR).log 2>&1 \
	  || (cat $(PROBE_DIR).log; exit 1)

# Every suite builds through one lock, because the top-level test target runs
# suites as parallel sub-makes that share this build folder.
HARNESS_LOCK     := $(HARNESS_BUILD)/.build.lock

.PHONY: harness-build
harness-build: $(HARNESS_TEST_BINS) $(PROBE_BIN) $(HARNESS_ELFS) $(SPIKE)

.PHONY: harness-locked-build
harness-locked-build:
	@mkdir -p $(HARNESS_BUILD)
	flock $(HARNESS_LOCK) $(MAKE) --no-print-directory harness-build

HARNESS_SUITES   := harness-decode harness-exec harness-float harness-uop-layout harness-spike-log harness-iss-spike
TOP_TESTS        += $(HARNESS_SUITES)
BUILD_FREE_TESTS += $(HARNESS_SUITES)

.PHONY: $(HARNESS_SUITES) harness-test
harness-decode: harness-locked-build
	$(HARNESS_BUILD)/test_decode

harness-exec: harness-locked-build
	$(HARNESS_BUILD)/test_exec

harness-float: harness-locked-build
	$(HARNESS_BUILD)/test_float

harness-uop-layout: harness-locked-build
	$(PROBE_BIN)

harness-spike-log: harness-locked-build
	$(HARNESS_BUILD)/test_spike_log $(SPIKE) $(HARNESS_PROGS)/sha.elf

harness-iss-spike: harness-locked-build
	$(HARNESS_BUILD)/test_iss_spike $(SPIKE) $(HARNESS_ELFS)

harness-test: harness-locked-build
	@status=0; for suite in $(HARNESS_SUITES); do \
	  $(MAKE) --no-print-directory $$suite || status=1; \
	done; exit $$status

.PHONY: harness-clean
harness-clean:
	rm -rf $(HARNESS_BUILD)

# ---------------------------------------------------------------------------
# Top-level model with the neighborhood
# ---------------------------------------------------------------------------

# Until dsc_top is in the build's file list, a ports-only stand-in from the
# build folder takes its place, so that the harness builds and runs alone.
TOP_OBJ          := obj_$(VARIANT)$(if $(filter 1,$(COVERAGE)),_coverage)
TOP_BIN          := $(TOP_OBJ)/Vdsc_top
TOP_FLIST        := rtl/dsc_$(VARIANT).f
TOP_STUB         := $(HARNESS_BUILD)/stub/dsc_top.sv
TOP_HAS_RTL      := $(filter dsc_top,$(MODULES))
TOP_RTL          := $(if $(TOP_HAS_RTL),,$(TOP_STUB))
TOP_CPP          := top_main.cpp neighborhood.cpp measure.cpp front_end.cpp cluster.cpp lsq.cpp reference.cpp engine_ports.cpp \
                    recovery_stats.cpp checker_events.cpp \
                    $(HARNESS_SOURCES)
TOP_DEFINES      := $(if $(filter lite,$(VARIANT)),-DDSC_LITE)
TOP_PROGS        := prog
TOP_ELFS         := $(patsubst $(HARNESS_PROGS)/%,$(TOP_PROGS)/%,$(HARNESS_ELFS))

# MODEL_JOBS compiles run at once on MODEL_GROUPS files. A build on fewer
# jobs can keep the groups of CI, whose size sets the compile time.
MODEL_JOBS       ?= $(NPROC)
MODEL_GROUPS     ?= $(NPROC)

# The model compiles at -O1 and its construction code at -O0, because -O2
# took about four times the compile for a few percent of simulation speed.
# CFLAGS hold no level of their own, which would override these.
TOP_VFLAGS       := --cc --exe --build -j $(MODEL_JOBS) --output-groups $(MODEL_GROUPS) \
                    --assert -O2 --x-assign unique --x-initial unique \
                    -Wno-fatal -Wno-lint -Wno-style --top-module dsc_top -Mdir $(TOP_OBJ) -o Vdsc_top \
                    -CFLAGS "-std=c++17 -I$(abspath $(HARNESS_DIR)) -I$(abspath include) $(TOP_DEFINES)" \
                    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
                    $(if $(filter 1,$(COVERAGE)),$(COVERAGE_VFLAGS))

# The instrumented lite model runs the three reset suites alone, so its loops
# are rolled. That halved its compile and ran the suites 1.4 times as long,
# about 120 CPU seconds less in all, while the other models would lose.
ifeq ($(VARIANT)$(COVERAGE),lite1)
  TOP_VFLAGS     += --unroll-count 1 --unroll-stmts 1
endif

$(TOP_BIN): $(RTL_FILES) $(CHK_FILES) $(TOP_RTL) $(addprefix $(HARNESS_DIR)/,$(TOP_CPP)) \
            $(wildcard $(HARNESS_DIR)/*.h) include/dsc_regs.h $(TOP_FLIST) $(CHK_FLIST)
	@test -n "$(TOP_HAS_RTL)" -o -f $(TOP_STUB) || \
	  { echo "dsc_top is not in $(TOP_FLIST) and $(TOP_STUB) is missing"; exit 1; }
	@mkdir -p $(TOP_OBJ)
	verilator $(TOP_VFLAGS) $(WAIVERS) -F $(TOP_FLIST) -F $(CHK_FLIST) $(TOP_RTL) \
	  $(addprefix $(abspath $(HARNESS_DIR))/,$(TOP_CPP)) > $(TOP_OBJ)/build.log 2>&1 \
	  || { tail -40 $(TOP_OBJ)/build.log; exit 1; }
	@echo "built $(TOP_BIN) ($(if $(TOP_HAS_RTL),design,ports-only stand-in))"

$(TOP_PROGS)/%.elf: $(HARNESS_PROGS)/%.elf
	@mkdir -p $(@D)
	cp $< $@

.PHONY: top-build top-shared-build top-locked-build top-progs
top-progs: $(TOP_ELFS)

top-build: $(TOP_BIN) top-shared-build

top-shared-build: $(TOP_ELFS) $(SPIKE) $(HARNESS_BUILD)/test_ports $(HARNESS_BUILD)/test_neighborhood

# Each model has a lock of its own, so that the plain and instrumented models
# of both builds can build side by side while the parts that they share build
# once, and the suites of a built model never wait for another model
top-locked-build:
	@mkdir -p $(HARNESS_BUILD)
	flock $(HARNESS_LOCK) $(MAKE) --no-print-directory top-shared-build
	flock $(HARNESS_BUILD)/.$(TOP_OBJ).lock $(MAKE) --no-print-directory $(TOP_BIN)

# Port packing against the package, without the design
$(HARNESS_BUILD)/test_ports: $(HARNESS_DIR)/tests/test_ports.cpp $(HARNESS_DIR)/engine_ports.cpp \
                             $(HARNESS_DIR)/engine_ports.h $(HARNESS_LIB)
	$(HARNESS_CXX) $(HARNESS_CXXFLAGS) $< $(HARNESS_DIR)/engine_ports.cpp $(HARNESS_LIB) -o $@

# Harness against the in-order stand-in engine
NEIGHBORHOOD_CPP := neighborhood.cpp measure.cpp front_end.cpp cluster.cpp lsq.cpp reference.cpp engine_ports.cpp \
                    recovery_stats.cpp checker_events.cpp
$(HARNESS_BUILD)/test_neighborhood: $(HARNESS_DIR)/tests/test_neighborhood.cpp $(HARNESS_DIR)/tests/engine_double.cpp \
                                    $(HARNESS_DIR)/tests/engine_double.h $(addprefix $(HARNESS_DIR)/,$(NEIGHBORHOOD_CPP)) \
                                    $(wildcard $(HARNESS_DIR)/*.h) include/dsc_regs.h $(HARNESS_LIB)
	$(HARNESS_CXX) $(HARNESS_CXXFLAGS) -Iinclude -I$(HARNESS_DIR)/tests $< $(HARNESS_DIR)/tests/engine_double.cpp \
	  $(addprefix $(HARNESS_DIR)/,$(NEIGHBORHOOD_CPP)) $(HARNESS_LIB) -o $@

-include dv/tests/suites/suites.mk

-include $(HARNESS_OBJECTS:.o=.d) $(HARNESS_TEST_BINS:=.d)
