# =============================================================================
# mutants.mk : mutant runs and their equivalence proofs
# =============================================================================

# Every mutant builds a copy of the checkout under build/mutants/<id> and runs
# the test named in dv/mutants/mutants.tsv on it. A survivor must be killed by
# a test, proved equivalent by its proof in dv/mutants/eqy/<id>.eqy, or listed
# in dv/mutants/waivers.tsv with a reason.

PYTHON         ?= python3
MUTANT_TABLE   := dv/mutants/mutants.tsv
MUTANT_PAIRS   := $(shell awk -F'\t' 'NR > 1 { print $$2 ":" $$1 }' $(MUTANT_TABLE))
MUTANT_UNITS   ?= $(sort $(foreach p,$(MUTANT_PAIRS),$(firstword $(subst :, ,$(p)))))
MUTANT_TIMEOUT ?= 900
EQY_JOBS       ?= 2
EQY_TIMEOUT    ?= 600

# Rows start in this order when make runs them in parallel: the units with
# the longest test runs first, then the others in table order
MUTANT_FIRST   ?= sbc chest win acq fft
MUTANT_RUN_ORDER := $(filter $(MUTANT_UNITS),$(MUTANT_FIRST)) $(filter-out $(MUTANT_FIRST),$(MUTANT_UNITS))
mutant_rows    = $(patsubst $(1):%,%,$(filter $(1):%,$(MUTANT_PAIRS)))
MUTANT_ROWS    := $(foreach u,$(MUTANT_RUN_ORDER),$(call mutant_rows,$(u)))

# A row with a proof starts it at once, beside its own simulation, because
# the proof is the longest job of the set and is judged only if the row
# survives. The proofs known to run longest go first.
MUTANT_PROOF_FIRST ?= 18 25 8
MUTANT_PROVED  := $(filter $(patsubst dv/mutants/eqy/%.eqy,%,$(wildcard dv/mutants/eqy/*.eqy)),$(MUTANT_ROWS))
MUTANT_PROOFS  := $(filter $(MUTANT_PROVED),$(MUTANT_PROOF_FIRST)) \
                  $(filter-out $(MUTANT_PROOF_FIRST),$(MUTANT_PROVED))

MUTANT_RUN     := $(PYTHON) dv/mutants/run.py

# The including makefile keeps its own default goal
MUTANT_GOAL    := $(.DEFAULT_GOAL)

.PHONY: mutants mutants-eqy $(foreach s,prepare simulate prove,$(addprefix mutant-$(s)-,$(MUTANT_ROWS)))

# -----------------------------------------------------------------------------
# Every row, with the proof of each row that has one
# -----------------------------------------------------------------------------
mutants: $(addprefix mutant-prepare-,$(MUTANT_PROOFS)) $(addprefix mutant-prove-,$(MUTANT_PROOFS)) \
         $(addprefix mutant-simulate-,$(MUTANT_ROWS))
	$(MUTANT_RUN) summary --units "$(MUTANT_UNITS)"

# Equivalence proofs alone
mutants-eqy: $(addprefix mutant-prove-,$(MUTANT_PROOFS))
	$(MUTANT_RUN) summary --proofs --units "$(MUTANT_UNITS)"

# -----------------------------------------------------------------------------
# Steps of one row
# -----------------------------------------------------------------------------
$(addprefix mutant-prepare-,$(MUTANT_ROWS)): mutant-prepare-%:
	@$(MUTANT_RUN) prepare $*

# The row's test is a make call of its own, which takes its jobs from the
# same pool as this one.
$(addprefix mutant-simulate-,$(MUTANT_ROWS)): mutant-simulate-%: mutant-prepare-%
	+@$(MUTANT_RUN) simulate $* --timeout $(MUTANT_TIMEOUT)

$(addprefix mutant-prove-,$(MUTANT_ROWS)): mutant-prove-%: mutant-prepare-%
	@$(MUTANT_RUN) prove $* --jobs $(EQY_JOBS) --timeout $(EQY_TIMEOUT)

.DEFAULT_GOAL  := $(MUTANT_GOAL)
