# =============================================================================
# gate.mk : top-level suite on the synthesized netlist
# =============================================================================

# The netlist of make synth runs in the harness with the platform's cell
# models and a model of the RAM macro. A netlist holds no bound checker, so
# the suite must be one that counts no checker event.
GATE_NETLIST  ?= $(BUILD)/synth/$(VARIANT)/dsc_top/dsc_top.v
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS    := $(addprefix $(GATE_CELL_DIR)/,\
  asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  asap7sc7p5t_OA_RVT_TT_201020.v \
  asap7sc7p5t_SEQ_RVT_TT_220101.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
  empty.v)
GATE_MODELS   := dv/gate/fakeram7_64x256.v

GATE_SUITE    ?= qsort-sha
GATE_JOBS     ?= 3
GATE_OBJ      := obj_gate_$(VARIANT)
GATE_BIN      := $(GATE_OBJ)/Vdsc_top
GATE_RUN_DIR  := $(BUILD)/gate/$(VARIANT)

# The options of the RTL model, less assertions, which a netlist lacks
GATE_VFLAGS   := --cc --exe --build -j $(GATE_JOBS) -O2 --x-assign unique --x-initial unique \
                 -Wno-fatal -Wno-lint -Wno-style --top-module dsc_top -Mdir $(GATE_OBJ) -o Vdsc_top \
                 -CFLAGS "-std=c++17 -I$(abspath $(HARNESS_DIR)) -I$(abspath include) $(TOP_DEFINES)" \
                 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: gate-build gate-test gate-netlist-check

include tools/gate.mk

# A netlist older than the RTL would test other sources
gate-netlist-check:
	@test -f $(GATE_NETLIST) || { echo "FAIL  gate: no netlist $(GATE_NETLIST) (make synth writes it)"; exit 1; }
	@stale=$$(find $(RTL_FILES) -newer $(GATE_NETLIST) | head -5); \
	  test -z "$$stale" || { echo "FAIL  gate: $(GATE_NETLIST) is older than $$stale"; exit 1; }

gate-build: gate-netlist-check
	@test -n "$(FLOW_HOME)" -a -d "$(GATE_CELL_DIR)" || { echo "FAIL  gate: FLOW_HOME must name the flow with the asap7 platform"; exit 1; }
	@mkdir -p $(HARNESS_BUILD)
	@flock $(HARNESS_LOCK) $(MAKE) --no-print-directory top-shared-build
	@$(MAKE) --no-print-directory $(GATE_BIN)

# The suite runs as in make test, from the same random start, and fails on
# any mismatch against Spike
gate-test: gate-build
	@test -n "$(TOP_SUITE_ARGS.$(GATE_SUITE))" || { echo "FAIL  gate: no top-level suite $(GATE_SUITE)"; exit 1; }
	@mkdir -p $(GATE_RUN_DIR)
	@start=$$(date +%s); \
	./$(GATE_BIN) --spike-binary $(SPIKE) --quiet --max-cycles 1000000 $(TOP_SUITE_ARGS.$(GATE_SUITE)) \
	  $(TOP_RANDOM_INIT) +verilator+seed+$(TOP_SUITE_SEED.$(GATE_SUITE)) > $(GATE_RUN_DIR)/$(GATE_SUITE).log 2>&1; \
	status=$$?; seconds=$$(( $$(date +%s) - start )); \
	grep -E '^(ERROR|FAIL)' $(GATE_RUN_DIR)/$(GATE_SUITE).log | head -20; \
	tail -n 1 $(GATE_RUN_DIR)/$(GATE_SUITE).log; \
	if [ $$status -eq 0 ]; then echo "PASS  gate-test $(VARIANT) top-$(GATE_SUITE) on the netlist ($$seconds s)"; \
	else echo "FAIL  gate-test $(VARIANT) top-$(GATE_SUITE) on the netlist, exit $$status ($$seconds s, $(GATE_RUN_DIR)/$(GATE_SUITE).log)"; fi; \
	exit $$status
