# =============================================================================
# Makefile : lint, test, elaboration and sign-off targets
# =============================================================================

ROOT    := $(abspath .)
PYTHON  ?= python3
SIM     ?= event
SEED    ?= 1

include tools/tools.mk

UNITS   := common

.PHONY: all lint test elab $(addprefix test-,$(UNITS))

all: lint test elab

# -----------------------------------------------------------------------------
# Unit and top-level tests
# -----------------------------------------------------------------------------
test: $(addprefix test-,$(UNITS))

$(addprefix test-,$(UNITS)): test-%:
	$(MAKE) --no-print-directory -f dv/unit.mk ROOT=$(ROOT) UNIT=$* SIM=$(SIM) SEED=$(SEED)
