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

synth: FORCE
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

# The stock flow runs with the router in place of OpenROAD and takes the
# netlist of the synthesis run below, made from the flow's own variables
PNR_TOP ?= dsc_top
PNR_DIR := $(BUILD)/pnr/$(VARIANT)
PNR_WORK := $(CURDIR)/$(PNR_DIR)
PNR_NETLIST := $(PNR_WORK)/$(PNR_TOP).v
PNR_VARS := $(PNR_WORK)/objects/asap7/$(PNR_TOP)_$(VARIANT)/base/vars.sh
ORFS := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DSC_VARIANT=$(VARIANT) DSC_TOP=$(PNR_TOP) \
  WORK_HOME=$(PNR_WORK) NUM_CORES=$(NPROC) PNR_TOOL=laypnr

pnr: FORCE
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || { echo "FAIL  pnr: FLOW_HOME must name the layout flow"; exit 1; }
	@test -n "$(filter $(PNR_TOP),$(MODULES))" || { echo "FAIL  pnr: $(PNR_TOP) is not in $(FLIST)"; exit 1; }
	@rm -rf $(PNR_DIR)
	@mkdir -p $(PNR_DIR)
	@$(ORFS) vars > $(PNR_DIR)/vars.log 2>&1 || { cat $(PNR_DIR)/vars.log; echo "FAIL  pnr: flow variables"; exit 1; }
	@( source $(PNR_VARS) && mkdir -p $$RESULTS_DIR $$REPORTS_DIR \
	  && $(GATESYN) --run-record $(PNR_DIR)/synth.run.json --orfs -o $(PNR_NETLIST) ) > $(PNR_DIR)/synth.log 2>&1 \
	  || { tail -30 $(PNR_DIR)/synth.log; echo "FAIL  pnr $(VARIANT) $(PNR_TOP): synthesis"; exit 1; }
	@$(ORFS) OPENROAD_EXE=$$(command -v $(LAYPNR)) SYNTH_NETLIST_FILES=$(PNR_NETLIST) finish \
	  > $(PNR_DIR)/flow.log 2>&1 \
	  || { tail -40 $(PNR_DIR)/flow.log; echo "FAIL  pnr $(VARIANT) $(PNR_TOP): layout"; exit 1; }
	@tools/pnr_check.sh $(PNR_WORK) $(PNR_TOP)_$(VARIANT) \
	  || { echo "FAIL  pnr $(VARIANT) $(PNR_TOP): sign-off checks"; exit 1; }
	@echo "PASS  pnr $(VARIANT) $(PNR_TOP)  ($(PNR_DIR))"

# =============================================================================
# Checkers in the simulator
# =============================================================================

include tools/sva.mk
include tools/formal_sim.mk
