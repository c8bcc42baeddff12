# =============================================================================
# coverage.mk : line, branch and cover-point coverage under Verilator
# =============================================================================

ROOT            ?= $(abspath .)
SEED            ?= 1

COVERAGE_DIR    := build/coverage
COVERAGE_UNITS  ?= $(patsubst dv/unit/%/test.mk,%,$(wildcard dv/unit/*/test.mk)) top
COVERAGE_JOBS   ?= 2
COVERAGE_MAKE   := $(firstword $(MAKEFILE_LIST))

# The including makefile keeps its own default goal
COVERAGE_GOAL   := $(.DEFAULT_GOAL)

.PHONY: coverage coverage-report coverage-run-top-here $(addprefix coverage-run-,$(COVERAGE_UNITS))

coverage: $(addprefix coverage-run-,$(COVERAGE_UNITS))
	$(MAKE) --no-print-directory -f $(COVERAGE_MAKE) coverage-report

# -----------------------------------------------------------------------------
# One unit: every parameter set, each with its own coverage.dat
# -----------------------------------------------------------------------------
# A failed test is reported by make test; here only missing data fails.
# $(call coverage_run,unit)
define coverage_run
rm -rf $(COVERAGE_DIR)/$(1)
mkdir -p $(COVERAGE_DIR)/$(1)
$(MAKE) -s --no-print-directory -f dv/unit.mk ROOT=$(ROOT) UNIT=$(1) list-jobs \
  > $(COVERAGE_DIR)/$(1)/runs.txt
$(MAKE) -k --no-print-directory -f dv/unit.mk ROOT=$(ROOT) UNIT=$(1) \
  SIM=verilator COVERAGE=1 SEED=$(SEED) BUILD=$(ROOT)/$(COVERAGE_DIR)/$(1) \
  VERILATOR_EXTRA="$(VERILATOR_EXTRA) --build-jobs $(COVERAGE_JOBS)" \
  > $(COVERAGE_DIR)/$(1)/unit.log 2>&1; echo $$? > $(COVERAGE_DIR)/$(1)/unit.rc
rm -f $(COVERAGE_DIR)/$(1)/*/*.gch
@grep -h '^$(1): .* passed' $(COVERAGE_DIR)/$(1)/unit.log || tail -n 3 $(COVERAGE_DIR)/$(1)/unit.log
@for run in $$(cat $(COVERAGE_DIR)/$(1)/runs.txt); do \
  test -s $(COVERAGE_DIR)/$(1)/verilator_$$run/coverage.dat || \
    { echo "$(1): run $$run left no coverage data"; exit 1; }; \
done
endef

COVERAGE_UNIT_RUNS = $(filter-out top,$(COVERAGE_UNITS))

$(addprefix coverage-run-,$(COVERAGE_UNIT_RUNS)): coverage-run-%:
	$(call coverage_run,$*)

coverage-run-top-here:
	$(call coverage_run,top)

# make test runs the top-level selection with coverage on (TOP_COVERAGE), so
# its data are taken from there when every run left them. Otherwise the
# selection runs here.
COVERAGE_TOP_RUNS = $(shell $(MAKE) -s --no-print-directory -f dv/unit.mk ROOT=$(ROOT) UNIT=top list-jobs)

coverage-run-top:
	@rm -rf $(COVERAGE_DIR)/top
	@missing=0; for run in $(COVERAGE_TOP_RUNS); do \
	  test -s build/test/top/verilator_$$run/coverage.dat || missing=1; \
	done; \
	if [ $$missing = 0 ]; then \
	  echo "top: coverage data of make test taken from build/test/top"; \
	else \
	  $(MAKE) --no-print-directory -f $(COVERAGE_MAKE) coverage-run-top-here; \
	fi

# -----------------------------------------------------------------------------
# Merge, exclusions and cover points
# -----------------------------------------------------------------------------
COVERAGE_DATA = $(foreach u,$(COVERAGE_UNITS),$(wildcard $(COVERAGE_DIR)/$(u)/verilator_*/coverage.dat)) \
                $(if $(filter top,$(COVERAGE_UNITS)),$(if $(wildcard $(COVERAGE_DIR)/top),,\
                  $(wildcard build/test/top/verilator_*/coverage.dat)))

coverage-report:
	rm -rf $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/annotate
	@test -n "$(strip $(COVERAGE_DATA))" || { echo "coverage: no coverage data"; exit 1; }
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DATA)
	$(PYTHON) dv/bin/coverage_check.py --root $(ROOT) --data $(COVERAGE_DIR)/merged.dat \
	  --waivers dv/coverage_waivers.tsv --points dv/cover_points.tsv --out $(COVERAGE_DIR); \
	  status=$$?; \
	  verilator_coverage --annotate $(COVERAGE_DIR)/annotate --annotate-min 1 \
	    $(COVERAGE_DIR)/filtered.dat > $(COVERAGE_DIR)/annotate.log || status=1; \
	  exit $$status

.DEFAULT_GOAL := $(COVERAGE_GOAL)
