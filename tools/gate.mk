# =============================================================================
# gate.mk : simulator commands of the gate-level runs
# =============================================================================

# Included by dv/gate/gate.mk, which names the netlist, the cell and macro
# models and the suite
POPPY ?= poppy

# =============================================================================
# Harness model of the netlist
# =============================================================================

# Poppy builds the harness model from Verilator's options. Verilator itself
# passed 15 GB within three minutes of reading the full-size netlist, and was
# stopped, while Poppy builds it in about four minutes and 8.5 GB.
$(GATE_BIN): $(GATE_NETLIST) $(GATE_MODELS) $(addprefix $(HARNESS_DIR)/,$(TOP_CPP)) $(wildcard $(HARNESS_DIR)/*.h)
	@rm -rf $(GATE_OBJ)
	@mkdir -p $(GATE_OBJ)
	@start=$$(date +%s); \
	/usr/bin/time -f 'cpu %U %S %M' $(POPPY) verilate $(GATE_VFLAGS) $(GATE_NETLIST) $(GATE_MODELS) $(GATE_CELLS) \
	  $(addprefix $(abspath $(HARNESS_DIR))/,$(TOP_CPP)) > $(GATE_OBJ)/build.log 2>&1 \
	  || { tail -40 $(GATE_OBJ)/build.log; echo "FAIL  gate: model not built"; exit 1; }; \
	echo "built $(GATE_BIN) from $(GATE_NETLIST) in $$(( $$(date +%s) - start )) s"

# =============================================================================
# Start from X
# =============================================================================

# The netlist runs from X with the cell models less their timing, and
# tb_gate_reset checks the control outputs from the first cycle after the
# resets. GATE_RESET_CYCLES=0 releases them before the first edge, a run that
# must fail.
GATE_RESET_DIR = $(BUILD)/gate/$(VARIANT)/reset
GATE_RESET_CYCLES ?= 1

.PHONY: gate-reset
gate-reset: gate-netlist-check
	@rm -rf $(GATE_RESET_DIR)
	@mkdir -p $(GATE_RESET_DIR)
	@start=$$(date +%s); \
	/usr/bin/time -f 'cpu %U %S %M' $(POPPY) sim -nospecify --build-threads $(GATE_JOBS) --threads 1 \
	  $(if $(filter lite,$(VARIANT)),-DDSC_LITE) --top tb_gate_reset \
	  rtl/pkg/dsc_pkg.sv $(GATE_NETLIST) $(GATE_MODELS) $(GATE_CELLS) dv/gate/tb_gate_reset.sv \
	  +reset_cycles=$(GATE_RESET_CYCLES) > $(GATE_RESET_DIR)/sim.log 2>&1; \
	status=$$?; seconds=$$(( $$(date +%s) - start )); \
	grep -E '^(cycle|reset held|PASS)|rror' $(GATE_RESET_DIR)/sim.log | head -20; \
	if [ $$status -eq 0 ] && grep -q '^PASS every control output known' $(GATE_RESET_DIR)/sim.log; then \
	  echo "PASS  gate-reset $(VARIANT) ($$seconds s)"; \
	else echo "FAIL  gate-reset $(VARIANT), exit $$status ($$seconds s, $(GATE_RESET_DIR)/sim.log)"; exit 1; fi
