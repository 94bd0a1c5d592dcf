# =============================================================================
# synth.mk : synthesis, layout and gate-level reset targets
# =============================================================================

SYNTH_DIR     ?= $(BUILD)/synth
SYNTH_NETLIST := $(SYNTH_DIR)/cbr_top.v
PNR_DIR       ?= $(SYNTH_DIR)/pnr
PNR_LOG_DIR    = $(PNR_DIR)/logs/asap7/cbr_top/base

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

.PHONY: synth pnr pnr-check gate-reset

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
pnr: synth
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
# Gate-level reset
# -----------------------------------------------------------------------------
# The netlist starts from X with the kit's cell models and no timing.
gate-reset: $(SYNTH_NETLIST)
	$(SIM) -nospecify $(SYNTH_NETLIST) $(ASAP7_CELL_MODELS) $(MACRO_MODELS) \
	  dv/gate/tb_gate_reset.sv \
	  --top tb_gate_reset --seed 1
