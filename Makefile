# =============================================================================
# Makefile : lint, test, elaboration and implementation targets
# =============================================================================

include tools/flow.mk

RTL_F   := rtl/cbr.f
CHK_F   := rtl/cbr_chk.f
TB_F    := dv/tb.f
MODEL_C := dv/model/cbr_flash_model.c
BUILD   := build
JOBS    ?= $(shell nproc)
# Wall-clock limit of one simulation run. The cycle watchdog of the
# testbench is the hang check; this limit only stops a run that the
# simulator cannot finish, and it is long because make ci runs coverage,
# the proofs and the tests side by side on the same cores.
RUN_LIMIT ?= 5400
PYTHON  ?= python3

include tools/synth.mk
include tools/mutant_eq.mk
include dv/coverage/coverage.mk



.PHONY: all ci ci-formal ci-checks tools-check lint lint-verilator lint-slang test test-unit test-top test-regmap test-scan-check elab mutants mutants-equivalence formal model clean

all: lint test elab

# Coverage starts at once, beside the proofs and the other checks, because its
# testbench build and its longest runs set the length of CI. The proofs and
# the other checks run at a lower priority, so that they take the cores the
# coverage jobs leave idle.
# Every part runs even when another fails (-k), and each part's output is
# printed in one piece when it ends.
CI_NICE ?= 5

ci: tools-check
	$(MAKE) --no-print-directory -k -j4 -Otarget coverage ci-formal ci-checks

ci-formal:
	nice -n $(CI_NICE) $(MAKE) --no-print-directory formal

ci-checks:
	nice -n $(CI_NICE) $(MAKE) --no-print-directory lint elab test mutants

tools-check:
	$(TOOL_VERSIONS)

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --timescale 1ns/1ps lint/waivers.vlt \
	  -f $(RTL_F) --top-module cbr_top

lint-slang:
	slang --timescale 1ns/1ps -f $(RTL_F) --top cbr_top
	slang --timescale 1ns/1ps -f $(RTL_F) -f $(CHK_F) --top cbr_top

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
UNIT_BENCHES := $(sort $(wildcard dv/unit/*/bench.f))

SCAN_DUMPS = $(BUILD)/tests/scan_exact_*.scan

test: test-regmap test-unit test-top test-scan-check

# generated register views must match the map
test-regmap:
	$(PYTHON) sw/gen_regs.py --check

test-unit:
	$(PYTHON) dv/run_units.py --sim "$(SIM)" --build $(BUILD)/unit --timeout $(RUN_LIMIT) \
	  $(UNIT_BENCHES)

test-top:
	rm -f $(SCAN_DUMPS)
	$(PYTHON) dv/run_tests.py --sim "$(SIM)" --random-init "$(call SIM_RANDOM_INIT,SEED)" \
	  --build $(BUILD)/tests -j $(JOBS) --timeout $(RUN_LIMIT)

# interpolated edges against a double-precision evaluation
test-scan-check: test-top
	$(PYTHON) dv/scripts/check_scan.py $(SCAN_DUMPS)

# -----------------------------------------------------------------------------
# Mutants: deliberate test bugs run on copies of the tree
# -----------------------------------------------------------------------------
# Surviving mutants, each with the module in which its equivalence is checked
# and any file outside rtl/ that the module needs, such as an observation
# wrapper around the unit.
MUTANT_EQ_RUNS := M07:cbr_ahb_port_obs:dv/mutants/cbr_ahb_port_obs.sv M09:cbr_line_buffer

mutants:
	$(PYTHON) dv/mutants/run.py --sim "$(SIM)" --random-init "$(call SIM_RANDOM_INIT,SEED)" \
	  --build $(BUILD)/mutants -j $(JOBS) --timeout $(RUN_LIMIT)

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
elab:
	$(ELAB_CMD)

# -----------------------------------------------------------------------------
# Formal proofs at small sizes
# -----------------------------------------------------------------------------
FORMAL_JOBS ?= 2

formal:
	FORMAL_JOBS=$(FORMAL_JOBS) bash formal/run.sh $(abspath $(BUILD))/formal

# -----------------------------------------------------------------------------
# Protocol models, outside CI
# -----------------------------------------------------------------------------
model:
	bash dv/murphi/run.sh $(BUILD)/murphi

clean:
	rm -rf $(BUILD)
