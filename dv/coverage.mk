# =============================================================================
# coverage.mk : line, branch and cover-point coverage under Verilator
# =============================================================================

ROOT            ?= $(abspath .)
PYTHON          ?= python3
SEED            ?= 1

COVERAGE_DIR    := build/coverage
COVERAGE_UNITS  ?= $(patsubst dv/unit/%/test.mk,%,$(wildcard dv/unit/*/test.mk)) top
COVERAGE_JOBS   ?= 2
COVERAGE_MAKE   := $(firstword $(MAKEFILE_LIST))

# The including makefile keeps its own default goal
COVERAGE_GOAL   := $(.DEFAULT_GOAL)

.PHONY: coverage coverage-report $(addprefix coverage-run-,$(COVERAGE_UNITS))

# Every unit runs even when another fails, and the report then fails
coverage: $(addprefix coverage-run-,$(COVERAGE_UNITS))
	$(MAKE) --no-print-directory -f $(COVERAGE_MAKE) coverage-report

# -----------------------------------------------------------------------------
# One unit: every parameter set, each with its own coverage.dat
# -----------------------------------------------------------------------------
$(addprefix coverage-run-,$(COVERAGE_UNITS)): coverage-run-%:
	rm -rf $(COVERAGE_DIR)/$*
	mkdir -p $(COVERAGE_DIR)/$*
	$(MAKE) -s --no-print-directory -f dv/unit.mk ROOT=$(ROOT) UNIT=$* \
	  --eval 'coverage-list-runs: ; @echo $$(TB_RUNS)' coverage-list-runs \
	  > $(COVERAGE_DIR)/$*/runs.txt
	$(MAKE) -k --no-print-directory -f dv/unit.mk ROOT=$(ROOT) UNIT=$* \
	  SIM=verilator COVERAGE=1 SEED=$(SEED) BUILD=$(ROOT)/$(COVERAGE_DIR)/$* \
	  VERILATOR_EXTRA="$(VERILATOR_EXTRA) --build-jobs $(COVERAGE_JOBS)" \
	  > $(COVERAGE_DIR)/$*/unit.log 2>&1; echo $$? > $(COVERAGE_DIR)/$*/unit.rc
	rm -f $(COVERAGE_DIR)/$*/verilator_*/*.gch
	@grep -h '^$*: .* passed' $(COVERAGE_DIR)/$*/unit.log || tail -n 3 $(COVERAGE_DIR)/$*/unit.log

# -----------------------------------------------------------------------------
# Merge, annotate and judge
# -----------------------------------------------------------------------------
COVERAGE_DATA = $(foreach u,$(COVERAGE_UNITS),$(wildcard $(COVERAGE_DIR)/$(u)/verilator_*/coverage.dat))

coverage-report:
	rm -rf $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/annotate
	$(if $(strip $(COVERAGE_DATA)),verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DATA))
	$(if $(strip $(COVERAGE_DATA)),verilator_coverage --annotate $(COVERAGE_DIR)/annotate \
	  --annotate-min 1 $(COVERAGE_DIR)/merged.dat > $(COVERAGE_DIR)/annotate.log)
	$(PYTHON) dv/bin/coverage_report.py --root $(ROOT) --data $(COVERAGE_DIR)/merged.dat \
	  --waivers dv/coverage_waivers.tsv --plan doc/verification.rst \
	  --report $(COVERAGE_DIR)/report.txt \
	  $(addprefix --unit $(COVERAGE_DIR)/,$(COVERAGE_UNITS))

.DEFAULT_GOAL := $(COVERAGE_GOAL)
