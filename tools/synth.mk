# =============================================================================
# synth.mk : synthesis, layout, equivalence and gate-level targets
# =============================================================================

SYNTH_DIR     ?= $(BUILD)/synth
SYNTH_NETLIST := $(SYNTH_DIR)/cbr_top.v
PNR_DIR       ?= $(SYNTH_DIR)/pnr
PNR_LOG_DIR    = $(PNR_DIR)/logs/asap7/cbr_top/base
PNR_NETLIST    = $(PNR_DIR)/results/asap7/cbr_top/base/6_final.v
EQUIV_DIR     ?= $(BUILD)/equiv
GATE_DIR      ?= $(BUILD)/gate
GATE_TEST     ?= host_remap

# the stock flow, driven by the router named in flow.mk
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
             WORK_HOME=$(abspath $(PNR_DIR)) \
             SYNTH_NETLIST_FILES=$(abspath $(SYNTH_NETLIST)) \
             OPENROAD_EXE=$(shell command -v $(PNR_EXE)) \
             NUM_CORES=$(JOBS)

# kit cell models and the project's macro models for the gate-level bench
ASAP7_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                    $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
MACRO_MODELS      = $(wildcard syn/models/*.sv)

.PHONY: synth pnr pnr-check gate-reset gate-host equiv equiv-synth equiv-pnr

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# Fails on negative slack, an untimed clock or a missing report.
synth:
	SYNTH_TOOL=$(SYNTH_TOOL) SYNTH_THREADS=$(JOBS) bash tools/synth.sh $(SYNTH_DIR)

# Timing is judged by the synth target alone, so a netlist that misses it
# still serves the gate-level reset check.
$(SYNTH_NETLIST): $(shell cat $(RTL_F)) syn/cbr_top.sdc tools/synth.sh tools/synth.tcl
	SYNTH_TOOL=$(SYNTH_TOOL) SYNTH_THREADS=$(JOBS) bash tools/synth.sh $(SYNTH_DIR) || test -s $@

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# The layout is judged after routing, so it starts from the netlist whether
# or not the synthesis estimate met the clock.
pnr: $(SYNTH_NETLIST)
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -n "$(shell command -v $(PNR_EXE))" || { echo "$(PNR_EXE) is not installed"; exit 1; }
	rm -rf $(PNR_DIR)
	$(PNR_FLOW)
	$(MAKE) --no-print-directory pnr-check

# The verdict line is looked for in the log as well, so a script that stops
# early without an error status still fails.
pnr-check:
	rm -f $(PNR_LOG_DIR)/check.log
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl RUN_LOG_NAME_STEM=check
	grep -q '^pnr check: PASS' $(PNR_LOG_DIR)/check.log

# -----------------------------------------------------------------------------
# Equivalence
# -----------------------------------------------------------------------------
# The reference and the stages come from the same synthesis run as the
# netlist, and the routed netlist is proved against that reference too.
equiv: equiv-synth equiv-pnr

equiv-synth: $(SYNTH_NETLIST)
	EQ_TOOL=$(EQ_TOOL) EQ_THREADS=$(JOBS) \
	  bash tools/equiv.sh synth $(SYNTH_NETLIST) $(SYNTH_DIR) $(EQUIV_DIR)/synth

equiv-pnr:
	@test -s $(PNR_NETLIST) || { echo "no routed netlist $(PNR_NETLIST): run make pnr"; exit 1; }
	EQ_TOOL=$(EQ_TOOL) EQ_THREADS=$(JOBS) \
	  bash tools/equiv.sh pnr $(PNR_NETLIST) $(SYNTH_DIR) $(EQUIV_DIR)/pnr

# -----------------------------------------------------------------------------
# Gate-level simulation
# -----------------------------------------------------------------------------
# The netlist starts from X with the kit's cell models and no timing. A run
# passes only on exit 0 with its pass line in the log.
RTL_PACKAGES = $(filter rtl/pkg/%,$(shell cat $(RTL_F)))

gate-reset: $(SYNTH_NETLIST)
	mkdir -p $(GATE_DIR)
	$(SIM) -nospecify $(SYNTH_NETLIST) $(ASAP7_CELL_MODELS) $(MACRO_MODELS) \
	  dv/gate/tb_gate_reset.sv \
	  --top tb_gate_reset --seed 1 > $(GATE_DIR)/gate_reset.log 2>&1 || \
	  { tail -n 20 $(GATE_DIR)/gate_reset.log; exit 1; }
	grep '^TEST PASSED gate_reset' $(GATE_DIR)/gate_reset.log

# one top-level host test on the netlist, with the bench of the RTL tests
gate-host: $(SYNTH_NETLIST)
	mkdir -p $(GATE_DIR)
	$(SIM) -nospecify $(SYNTH_NETLIST) $(ASAP7_CELL_MODELS) $(MACRO_MODELS) \
	  $(RTL_PACKAGES) -f $(TB_F) dv/tests/$(GATE_TEST).sv $(MODEL_C) \
	  --top cbr_tb --seed 1 +test=$(GATE_TEST) +seed=1 > $(GATE_DIR)/$(GATE_TEST).log 2>&1 || \
	  { tail -n 20 $(GATE_DIR)/$(GATE_TEST).log; exit 1; }
	grep -x 'TEST PASSED $(GATE_TEST)' $(GATE_DIR)/$(GATE_TEST).log
