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
# simulator cannot finish, and it is long for the full-length runs of
# make regress under coverage.
RUN_LIMIT ?= 5400
PYTHON  ?= python3

# the runners import each other, and nothing may be written beside the sources
export PYTHONDONTWRITEBYTECODE := 1

include tools/synth.mk
include tools/mutant_eq.mk
include dv/coverage/coverage.mk



.PHONY: all ci ci-parts regress regress-parts tools-check lint lint-verilator lint-slang test test-unit test-top test-regmap test-bch-vectors test-scan-check test-plan test-regress test-regress-scan-check elab mutants mutants-equivalence formal formal-regress model clean

all: lint test elab

# The coverage testbench is built first, on every slot, because its compile
# is the longest single step. Then all other parts run side by side and share
# the JOBS slots of one make jobserver: every runner takes a slot for each
# simulation, build, compile or proof it starts. Every part runs even when
# another fails (-k), and each part's output is printed in one piece when it
# ends.
PARALLEL = $(MAKE) --no-print-directory -k -j$(JOBS) --jobserver-style=fifo -Otarget
CI_PARTS = coverage-runs formal lint elab test mutants
CI_ALL   = coverage-build $(CI_PARTS)

# The closing line counts the parts that passed and failed.
ci: tools-check
	@rm -rf $(BUILD)/ci; mkdir -p $(BUILD)/ci
	@$(PARALLEL) ci-part-coverage-build; \
	$(PARALLEL) ci-parts; \
	passed=$$(grep -l '^pass$$' $(addprefix $(BUILD)/ci/,$(CI_ALL)) 2>/dev/null | wc -l); \
	failed=$$(( $(words $(CI_ALL)) - passed )); \
	for part in $(CI_ALL); do \
	  grep -q '^pass$$' $(BUILD)/ci/$$part 2>/dev/null || echo "FAIL  make $$part"; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

ci-parts: $(addprefix ci-part-,$(CI_PARTS))

ci-part-%:
	@if $(MAKE) --no-print-directory $*; then echo pass > $(BUILD)/ci/$*; \
	else echo fail > $(BUILD)/ci/$*; exit 1; fi

# Release run: every top-level test at full length, the unit benches and the
# deep proofs.
regress: tools-check
	$(PARALLEL) regress-parts

regress-parts: test-regmap test-unit test-regress-scan-check formal-regress

tools-check:
	$(TOOL_VERSIONS)

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: lint-verilator lint-slang

# The BCH decoder is not instantiated under cbr_top yet, so each pair unit is also
# linted as its own top, from the files it needs.
BCH_LINT_FILES := rtl/pkg/cbr_pkg.sv rtl/pkg/cbr_bch_pkg.sv rtl/ecc/cbr_bch_enc.sv rtl/ecc/cbr_bch_dec.sv

lint-verilator:
	verilator --lint-only -Wall --timescale 1ns/1ps lint/waivers.vlt \
	  -f $(RTL_F) --top-module cbr_top
	verilator --lint-only -Wall --timescale 1ns/1ps lint/waivers.vlt \
	  $(BCH_LINT_FILES) --top-module cbr_bch_enc
	verilator --lint-only -Wall --timescale 1ns/1ps lint/waivers.vlt \
	  $(BCH_LINT_FILES) --top-module cbr_bch_dec

lint-slang:
	slang --timescale 1ns/1ps -f $(RTL_F) --top cbr_top
	slang --timescale 1ns/1ps -f $(RTL_F) -f $(CHK_F) --top cbr_top
	slang --timescale 1ns/1ps $(BCH_LINT_FILES) --top cbr_bch_enc
	slang --timescale 1ns/1ps $(BCH_LINT_FILES) rtl/chk/cbr_bch_dec_chk.sv --top cbr_bch_dec

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
UNIT_BENCHES := $(sort $(wildcard dv/unit/*/bench.f))

SCAN_DUMPS = $(BUILD)/tests/run/scan_exact_*/scan_exact_*.scan
REGRESS_SCAN_DUMPS = $(BUILD)/regress/run/scan_exact_*/scan_exact_*.scan

test: test-regmap test-bch-vectors test-unit test-top test-scan-check test-plan

# generated register views must match the map
test-regmap:
	$(PYTHON) sw/gen_regs.py --check

# BCH vectors against their generator and the galois package
test-bch-vectors:
	$(PYTHON) dv/unit/bch/bch_ref.py --check
	$(PYTHON) dv/unit/bch/bch_galois_check.py

test-unit:
	$(PYTHON) dv/run_units.py --sim "$(SIM)" --build $(BUILD)/unit -j $(JOBS) --timeout $(RUN_LIMIT) \
	  $(UNIT_BENCHES)

test-top:
	rm -f $(SCAN_DUMPS)
	$(PYTHON) dv/run_tests.py --sim "$(SIM)" --random-init "$(call SIM_RANDOM_INIT,SEED)" \
	  --sim-error '$(SIM_ERROR_LINE)' --build $(BUILD)/tests -j $(JOBS) --timeout $(RUN_LIMIT)

# interpolated edges against a double-precision evaluation
test-scan-check: test-top
	$(PYTHON) dv/scripts/check_scan.py $(SCAN_DUMPS)

# every test that a point of the test plan names must pass
test-plan: test-top
	$(PYTHON) dv/coverage/report.py --plan-tests $(BUILD)/tests/results.txt

# every top-level test at full length (+regress)
test-regress:
	rm -f $(REGRESS_SCAN_DUMPS)
	$(PYTHON) dv/run_tests.py --regress --sim "$(SIM)" \
	  --random-init "$(call SIM_RANDOM_INIT,SEED)" --sim-error '$(SIM_ERROR_LINE)' \
	  --build $(BUILD)/regress -j $(JOBS) --timeout $(RUN_LIMIT)

test-regress-scan-check: test-regress
	$(PYTHON) dv/scripts/check_scan.py $(REGRESS_SCAN_DUMPS)

# -----------------------------------------------------------------------------
# Mutants: deliberate test bugs run on copies of the tree
# -----------------------------------------------------------------------------
# Surviving mutants, each with the module in which its equivalence is checked
# and any file outside rtl/ that the module needs, such as an observation
# wrapper around the unit.
MUTANT_EQ_RUNS := M07:cbr_ahb_port_obs:dv/mutants/cbr_ahb_port_obs.sv M09:cbr_line_buffer

mutants:
	$(PYTHON) dv/mutants/run.py --sim "$(SIM)" --random-init "$(call SIM_RANDOM_INIT,SEED)" \
	  --sim-error '$(SIM_ERROR_LINE)' --build $(BUILD)/mutants -j $(JOBS) --timeout $(RUN_LIMIT)

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
# The BCH pair units are checked as their own tops until the bank holds them.
elab:
	$(call ELAB_CMD,cbr_top)
	$(call ELAB_CMD,cbr_bch_enc)
	$(call ELAB_CMD,cbr_bch_dec)

# -----------------------------------------------------------------------------
# Formal proofs at small sizes: CI depths, and the release depths
# -----------------------------------------------------------------------------
FORMAL_JOBS ?= $(JOBS)

formal:
	FORMAL_JOBS=$(FORMAL_JOBS) bash formal/run.sh $(abspath $(BUILD))/formal ci

formal-regress:
	FORMAL_JOBS=$(FORMAL_JOBS) bash formal/run.sh $(abspath $(BUILD))/formal-regress regress

# -----------------------------------------------------------------------------
# Protocol models, outside CI
# -----------------------------------------------------------------------------
model:
	bash dv/murphi/run.sh $(BUILD)/murphi

clean:
	rm -rf $(BUILD)
