# =============================================================================
# tools.mk : commands of the synthesis and layout tools
# =============================================================================

GATESYN ?= gatesyn
LAYPNR ?= laypnr

# =============================================================================
# Elaboration check
# =============================================================================

# Synthesis reads the design as written and refuses latches, logic loops,
# undriven and multiply driven nets. The clock gate is the only black box, so
# any other instance left in the flat result fails the check.
GATESYN_LINT := $(GATESYN) lint --rules chip --no-latches \
  --blackbox dsc_clock_gate --clock clk --reset rst_n

$(ELAB_DIR)/%.elab: FORCE
	$(call logged,elab $(VARIANT) $*,$@.log,\
	  $(GATESYN_LINT) --top $* --elab $@.sv --cases $@.cases -F $(FLIST) \
	  && tools/elab_boxes.sh $@.sv dsc_clock_gate)

# =============================================================================
# Synthesis at full size
# =============================================================================

ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
ASAP7_LIBS := $(addprefix $(ASAP7_DIR)/lib/NLDM/,\
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  fakeram7_64x256.lib)
ASAP7_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF*

SYNTH_TOP ?= dsc_top
SYNTH_DIR := $(BUILD)/synth/$(VARIANT)/$(SYNTH_TOP)
SYNTH_DEFINES := DSC_ASAP7 $(if $(filter lite,$(VARIANT)),DSC_LITE)

# The whole engine is synthesized in both builds, unless the command line
# names one. A unit alone is synthesized in the build given.
SYNTH_VARIANTS := $(if $(and $(filter dsc_top,$(SYNTH_TOP)),$(filter-out command line,$(origin VARIANT))),$(VARIANTS),$(VARIANT))

synth: FORCE
	@status=0; for variant in $(SYNTH_VARIANTS); do \
	  $(MAKE) --no-print-directory synth-build VARIANT=$$variant || status=1; \
	done; exit $$status

synth-build: FORCE
	@test -n "$(FLOW_HOME)" -a -d "$(ASAP7_DIR)" || { echo "FLOW_HOME must name the flow with the asap7 platform"; exit 1; }
	@test -n "$(filter $(SYNTH_TOP),$(MODULES))" || { echo "FAIL  synth: $(SYNTH_TOP) is not in $(FLIST)"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@SYNTH_TOP=$(SYNTH_TOP) SYNTH_OUT=$(SYNTH_DIR) SYNTH_SDC=syn/dsc_synth.sdc \
	SYNTH_LIBS="$(ASAP7_LIBS)" SYNTH_DONT_USE="$(ASAP7_DONT_USE)" \
	SYNTH_DEFINES="$(SYNTH_DEFINES)" SYNTH_FILES="$(RTL_FILES)" SYNTH_THREADS=$(NPROC) \
	$(GATESYN) --run-record $(SYNTH_DIR)/synth.run.json tools/synth.tcl > $(SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -30 $(SYNTH_DIR)/synth.log; echo "FAIL  synth $(VARIANT) $(SYNTH_TOP)"; exit 1; }
	@grep -E "^(cells|registers|area|worst slack|total negative slack) " $(SYNTH_DIR)/synth.log
	@tools/synth_summary.sh $(SYNTH_DIR)/synth.log
	@awk '/^worst slack / && $$3 < 0 { bad = 1 } END { exit bad }' $(SYNTH_DIR)/synth.log \
	  || { echo "FAIL  synth $(VARIANT) $(SYNTH_TOP): negative slack ($(SYNTH_DIR)/synth.log)"; exit 1; }
	@echo "PASS  synth $(VARIANT) $(SYNTH_TOP)  ($(SYNTH_DIR)/$(SYNTH_TOP).v)"

# =============================================================================
# Layout
# =============================================================================

# The engine is laid out unit by unit, the units that met the clock in
# synthesis first. The stock flow runs with laypnr in place of OpenROAD and
# takes gatesyn's netlist of the same unit, made from the flow's own variables.
# Of the lite build's units only the power monitor differs from the smt2
# build's, so the lite build lays out that unit alone. Plain make pnr takes
# both builds, and a build or unit list on the command line only that.
PNR_UNITS.smt2 := dsc_pm dsc_free dsc_rob dsc_ckpt dsc_tc \
  dsc_replay dsc_disp dsc_sched dsc_rat dsc_tsel dsc_tfill
PNR_UNITS.lite := dsc_pm
PNR_UNITS ?= $(PNR_UNITS.$(VARIANT))
PNR_VARIANTS := $(if $(filter command,$(origin VARIANT) $(origin PNR_UNITS)),$(VARIANT),$(VARIANTS))
PNR_CORES ?= 3

# Units that another unit at full size places as macros. Each leaves an
# abstract of its layout, a LEF view and a Liberty model for each corner,
# beside its results, so it is laid out ahead of the unit that places it. The
# row of that unit passes only if the block's own row passes.
PNR_BLOCKS ?= dsc_sched_bank
PNR_LAYOUTS := $(sort $(PNR_UNITS) $(PNR_BLOCKS))
PNR_ROOT := $(BUILD)/pnr/$(VARIANT)

pnr_work = $(CURDIR)/$(PNR_ROOT)/$(1)

# The floorplan hook has the port clock follow the tree's insertion delay, as
# the neighbours' registers do. The setting is kept in the design for every
# later step. The platform hook, read as each step loads the design, keeps
# the platform's own settings and adds the hold buffer cap of config.mk. The
# synthesis hook and the hook ahead of the floorplan keep the ports and logic
# of the modules that config.mk keeps, so that each can be proved alone.
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DSC_VARIANT=$(VARIANT) DSC_TOP=$(1) \
  WORK_HOME=$(call pnr_work,$(1)) NUM_CORES=$(PNR_CORES) PNR_TOOL=laypnr \
  POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_floorplan.tcl \
  PLATFORM_TCL=$(CURDIR)/tools/pnr_platform.tcl \
  SYNTH_GATESYN_TCL=$(CURDIR)/tools/synth_keep.tcl \
  PRE_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_modules.tcl

# Each unit leaves its row in row.txt, whatever step it stops at
pnr: FORCE
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || { echo "FAIL  pnr: FLOW_HOME must name the layout flow"; exit 1; }
	@status=0; for variant in $(PNR_VARIANTS); do \
	  $(MAKE) --no-print-directory pnr-build VARIANT=$$variant || status=1; \
	done; exit $$status

pnr-build: FORCE
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || true; \
	done
	@tools/pnr_check.sh table $(PNR_ROOT) $(PNR_UNITS)

$(addprefix pnr-,$(PNR_LAYOUTS)): pnr-%: FORCE
	@rm -rf $(PNR_ROOT)/$*
	@mkdir -p $(PNR_ROOT)/$*
	@test -n "$(filter $*,$(MODULES))" || tools/pnr_check.sh stop $(PNR_ROOT)/$* "not in $(FLIST)"
	@echo "$*  layout started $$(date -u +%H:%M)"
	@$(call pnr_flow,$*) vars > $(PNR_ROOT)/$*/vars.log 2>&1 \
	  || tools/pnr_check.sh stop $(PNR_ROOT)/$* "flow variables"
	@( source $(call pnr_work,$*)/objects/asap7/$*_$(VARIANT)/base/vars.sh \
	  && mkdir -p $$RESULTS_DIR $$REPORTS_DIR \
	  && SYNTH_GATESYN_STAGES=$(call pnr_work,$*)/stages /usr/bin/time -f 'cpu %U %S %M' $(GATESYN) --run-record $(PNR_ROOT)/$*/synth.run.json --orfs \
	    -o $(call pnr_work,$*)/$*.v ) > $(PNR_ROOT)/$*/synth.log 2>&1 \
	  || tools/pnr_check.sh stop $(PNR_ROOT)/$* synthesis
	@/usr/bin/time -f 'cpu %U %S %M' $(call pnr_flow,$*) OPENROAD_EXE=$$(command -v $(LAYPNR)) \
	  SYNTH_NETLIST_FILES=$(call pnr_work,$*)/$*.v finish > $(PNR_ROOT)/$*/flow.log 2>&1 \
	  || tools/pnr_check.sh stop $(PNR_ROOT)/$* layout
	@$(if $(filter $*,$(PNR_BLOCKS)),$(call pnr_flow,$*) OPENROAD_EXE=$$(command -v $(LAYPNR)) \
	  SYNTH_NETLIST_FILES=$(call pnr_work,$*)/$*.v do-generate_abstract > $(PNR_ROOT)/$*/abstract.log 2>&1 \
	  || tools/pnr_check.sh stop $(PNR_ROOT)/$* abstract,true)
	@tools/pnr_check.sh unit $(PNR_ROOT)/$* $*_$(VARIANT) || echo "$*  figures incomplete"
	@$(MAKE) --no-print-directory eqcheck-$*
	@tools/pnr_check.sh row $(PNR_ROOT)/$* $*

# Sign-off figures again on the layouts in place, with the proof's last result
pnr-signoff: FORCE
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-signoff-$$unit || true; \
	done
	@tools/pnr_check.sh table $(PNR_ROOT) $(PNR_UNITS)

$(addprefix pnr-signoff-,$(PNR_LAYOUTS)): pnr-signoff-%: FORCE
	@test -d $(PNR_ROOT)/$*/results || { echo "FAIL  pnr-signoff: $* has no layout"; exit 1; }
	@tools/pnr_check.sh unit $(PNR_ROOT)/$* $*_$(VARIANT) || echo "$*  figures incomplete"
	@tools/pnr_check.sh row $(PNR_ROOT)/$* $*

# =============================================================================
# Equivalence of a routed unit
# =============================================================================

# The reference is the unit's RTL as written, with the defines of its layout,
# and the candidate is the routed netlist. Both sit one folder below the
# check's own folder, as the checker refuses inputs in its working folder. A
# unit laid out with kept modules is proved module by module, and its top with
# those modules boxed on both sides (tools/eqcheck_unit.sh). Each proof stops
# as undecided, which fails, before it takes more than EQ_RSS_GB.
EQ_LIBS = $(ASAP7_LIBS)
EQ_BUDGET_S ?= 900
EQ_RSS_GB ?= 6.5

$(addprefix eqcheck-,$(PNR_LAYOUTS)): eqcheck-%: FORCE
	@rm -rf $(PNR_ROOT)/$*/eq
	@( source $(call pnr_work,$*)/objects/asap7/$*_$(VARIANT)/base/vars.sh \
	  && GATESYN="$(GATESYN)" EQ_LIBS="$(EQ_LIBS)" EQ_DEFINES="$$VERILOG_DEFINES" EQ_RTL="$(RTL_FILES)" \
	    EQ_BUDGET_S=$(EQ_BUDGET_S) EQ_RSS_GB=$(EQ_RSS_GB) \
	    tools/eqcheck_unit.sh $(PNR_ROOT)/$*/eq $* \
	    $(call pnr_work,$*)/results/asap7/$*_$(VARIANT)/base/6_final.v $(call pnr_work,$*)/stages ) \
	  || { mkdir -p $(PNR_ROOT)/$*/eq; echo fail > $(PNR_ROOT)/$*/eq/result; }
	@echo "$*  eqcheck: $$(cat $(PNR_ROOT)/$*/eq/result)"

# =============================================================================
# Checkers in the simulator
# =============================================================================

include tools/sva.mk
