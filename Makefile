# =============================================================================
# Makefile : lint, test, elaboration and sign-off targets
# =============================================================================

ROOT    := $(abspath .)
PYTHON  ?= python3
SIM     ?= event
SEED    ?= 1

include tools/tools.mk

UNITS   := $(patsubst dv/unit/%/test.mk,%,$(wildcard dv/unit/*/test.mk))

.PHONY: all lint test elab $(addprefix test-,$(UNITS))

all: lint test elab

# -----------------------------------------------------------------------------
# Unit and top-level tests
# -----------------------------------------------------------------------------
# Every unit runs even when one fails; the summary gives the closing count.
test:
	rm -rf build/test/*/$(SIM)_*
	$(MAKE) -k --no-print-directory $(addprefix test-,$(UNITS)); \
	  status=$$?; $(PYTHON) dv/bin/summary.py --sim $(SIM) $(UNITS); exit $$status

$(addprefix test-,$(UNITS)): test-%:
	$(MAKE) --no-print-directory -f dv/unit.mk ROOT=$(ROOT) UNIT=$* SIM=$(SIM) SEED=$(SEED)
