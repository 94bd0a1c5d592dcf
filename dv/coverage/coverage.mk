# =============================================================================
# coverage.mk : line and branch coverage of the RTL under Verilator
# =============================================================================

COV_BUILD      ?= $(BUILD)/cov
COV_JOBS       ?= $(JOBS)
COV_BUILD_JOBS ?= 2
COV_LINE_MIN   ?= 90
COV_BRANCH_MIN ?= 90
COV_SAVE_TIMES ?=

# Verilator's error, fatal and failed-assertion lines, the message in group 1
COV_ERROR_LINE = ^(?:\[[0-9]+\] )?%(?:Error|Fatal)[^:]*: (?:[^ :]+:[0-9]+: )?(?:Assertion failed in [^ ]+: )?(.*)

COV_REPORT = $(PYTHON) dv/coverage/report.py $(COV_BUILD)/merged.dat \
  --line $(COV_LINE_MIN) --branch $(COV_BRANCH_MIN) --uncovered $(COV_BUILD)/uncovered.txt

COV_RUN = $(PYTHON) dv/coverage/run.py --build $(COV_BUILD) -j $(COV_JOBS) --timeout $(RUN_LIMIT) \
  --build-jobs $(COV_BUILD_JOBS) --sim-error '$(COV_ERROR_LINE)' \
  $(if $(COV_SAVE_TIMES),--save-times $(COV_SAVE_TIMES))

.PHONY: coverage coverage-build coverage-runs coverage-all coverage-report

# The testbench is built on every slot before the runs start.
coverage: coverage-build
	$(MAKE) --no-print-directory coverage-runs

coverage-build:
	$(COV_RUN) --stage build

# The report is printed even when a run fails, and make then fails.
coverage-runs:
	status=0; \
	$(COV_RUN) --stage run || status=1; \
	$(COV_REPORT) || status=1; \
	exit $$status

# every unit bench and top-level test, the data for choosing the coverage runs
coverage-all:
	status=0; \
	$(COV_RUN) --all || status=1; \
	$(COV_REPORT) || status=1; \
	exit $$status

coverage-report:
	$(COV_REPORT)
