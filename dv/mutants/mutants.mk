# =============================================================================
# mutants.mk : mutant runs and their equivalence proofs
# =============================================================================

# Every mutant builds a copy of the checkout under build/mutants/<id> and runs
# the test named in dv/mutants/mutants.tsv on it. A survivor must be killed by
# a test, proved equivalent by its proof in dv/mutants/eqy/<id>.eqy, or listed
# in dv/mutants/waivers.tsv with a reason.

PYTHON         ?= python3
MUTANT_TABLE   := dv/mutants/mutants.tsv
MUTANT_UNITS   ?= $(sort $(shell awk -F'\t' 'NR > 1 { print $$2 }' $(MUTANT_TABLE)))
MUTANT_JOBS    ?= 2
MUTANT_TIMEOUT ?= 900
EQY_JOBS       ?= 2
EQY_TIMEOUT    ?= 600

# The including makefile keeps its own default goal
MUTANT_GOAL    := $(.DEFAULT_GOAL)

.PHONY: mutants mutants-eqy

# Simulation of each row, with the proof of a survivor that has one
mutants:
	$(PYTHON) dv/mutants/run.py --units "$(MUTANT_UNITS)" --jobs $(MUTANT_JOBS) \
	  --timeout $(MUTANT_TIMEOUT) --eqy-timeout $(EQY_TIMEOUT)

# Equivalence proofs alone, one after another
mutants-eqy:
	$(PYTHON) dv/mutants/run.py --prove --units "$(MUTANT_UNITS)" --eqy-jobs $(EQY_JOBS) \
	  --eqy-timeout $(EQY_TIMEOUT)

.DEFAULT_GOAL  := $(MUTANT_GOAL)
