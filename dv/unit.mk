# =============================================================================
# unit.mk : runs one unit's cocotb tests on every parameter set
# =============================================================================

ROOT     ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
ifndef PYTHON
PYTHON   := $(or $(wildcard $(ROOT)/build/venv/bin/python),$(shell python3 -c 'import sys; print(sys.executable)'))
endif
SIM      ?= event
SEED     ?= 1
UNIT_DIR ?= $(if $(filter top,$(UNIT)),dv/top,dv/unit/$(UNIT))
BUILD     = $(ROOT)/build/test/$(UNIT)

include $(ROOT)/tools/tools.mk
include $(ROOT)/$(UNIT_DIR)/test.mk

TB_RUNS  ?= default

# The RAM wrappers and macro models serve every harness that uses a FIFO or RAM
WRAP_FILES := rtl/common/vz_ram_sp.v rtl/common/vz_ram_dp.v \
              $(patsubst $(ROOT)/%,%,$(sort $(wildcard $(ROOT)/rtl/macros/*.v)))
override TB_FILES := $(filter-out $(WRAP_FILES),$(TB_FILES)) $(WRAP_FILES)
TB_DUT   ?=

# -----------------------------------------------------------------------------
# Parts of a long run
# -----------------------------------------------------------------------------
# TB_PARTS_<run> names parts that run in parallel, each holding the tests
# that match TB_PART_<run>_<part>. The part <run>_rest takes every test that
# matches none of them, so a test added later still runs.
# Under Verilator the parts share one model, built once before them.
part_jobs = $(if $(TB_PARTS_$(1)),$(addprefix $(1)_,$(TB_PARTS_$(1)) rest),$(1))
part_rest = ^(?!.*($(subst $(space),|,$(strip $(foreach p,$(TB_PARTS_$(1)),$(TB_PART_$(1)_$(p)))))))

empty :=
space := $(empty) $(empty)

define part_vars
TB_PARAMS_$(1)_$(2) ?= $$(TB_PARAMS_$(1))
TB_TOP_$(1)_$(2)    ?= $$(TB_TOP_$(1))
TB_MODULE_$(1)_$(2) ?= $$(TB_MODULE_$(1))
TB_DUT_$(1)_$(2)    ?= $$(TB_DUT_$(1))
TB_SHARE_$(1)_$(2)  ?= $$(or $$(TB_SHARE_$(1)),model_$(1))
TB_FILTER_$(1)_$(2) := $(if $(filter rest,$(2)),$$(call part_rest,$(1)),$$(TB_PART_$(1)_$(2)))
endef

$(foreach r,$(TB_RUNS),$(foreach p,$(TB_PARTS_$(r)) $(if $(TB_PARTS_$(r)),rest), \
  $(eval $(call part_vars,$(r),$(p)))))

TB_JOBS  := $(foreach r,$(TB_RUNS),$(call part_jobs,$(r)))

.PHONY: all list-jobs $(TB_JOBS)
all: $(TB_JOBS)
	$(PYTHON) $(ROOT)/dv/bin/check_results.py --unit $(UNIT) \
	  $(if $(SIM_FAIL_PATTERN),--fail-pattern '$(SIM_FAIL_PATTERN)') \
	  $(foreach j,$(TB_JOBS),$(BUILD)/$(SIM)_$(j)/results.xml)

list-jobs:
	@echo $(TB_JOBS)

# Line and branch coverage is counted by Verilator alone. The switch stays out
# of the environment, where cocotb would take it for Python code coverage.
ifeq ($(COVERAGE)-$(filter verilator,$(SIM)),1-)
$(error COVERAGE=1 needs SIM=verilator)
endif
unexport COVERAGE

ifeq ($(SIM),verilator)

# -----------------------------------------------------------------------------
# Verilator
# -----------------------------------------------------------------------------
# $(call verilator_run,job,extra options)
verilator_run = $(PYTHON) $(ROOT)/dv/bin/run_verilator.py --root $(ROOT) \
  --build $(BUILD)/$(SIM)_$(1) --top $(or $(TB_TOP_$(1)),$(TB_TOP)) \
  --module $(or $(TB_MODULE_$(1)),$(TB_MODULE)) \
  --unit-dir $(ROOT)/$(UNIT_DIR) --seed $(SEED) $(if $(filter 1,$(COVERAGE)),--coverage) $(VERILATOR_EXTRA) \
  $(if $(TB_SHARE_$(1)),--shared-build $(BUILD)/$(TB_SHARE_$(1))) \
  $(addprefix --param ,$(TB_PARAMS_$(1))) $(addprefix --flist ,$(TB_FLISTS)) \
  $(addprefix --file ,$(TB_FILES)) $(2)

# A shared model is built by its own target, so that the runs waiting for it
# hold no job slot. The first job that names a model gives its options.
TB_MODELS := $(sort $(foreach j,$(TB_JOBS),$(TB_SHARE_$(j))))
model_job  = $(firstword $(foreach j,$(TB_JOBS),$(if $(filter $(1),$(TB_SHARE_$(j))),$(j))))

.PHONY: $(addprefix model-,$(TB_MODELS))
$(addprefix model-,$(TB_MODELS)): model-%:
	$(call verilator_run,$(call model_job,$*),--build-only)

$(foreach j,$(TB_JOBS),$(if $(TB_SHARE_$(j)),$(eval $(j): model-$(TB_SHARE_$(j)))))

$(TB_JOBS):
	$(call verilator_run,$@,$(if $(TB_FILTER_$@),--filter '$(TB_FILTER_$@)'))

else

# -----------------------------------------------------------------------------
# Event simulator
# -----------------------------------------------------------------------------
$(TB_JOBS):
	$(if $(TB_FILTER_$@),export COCOTB_TEST_FILTER='$(TB_FILTER_$@)' &&) \
	$(call tool_sim_cocotb,$(BUILD)/$(SIM)_$@,$(or $(TB_TOP_$@),$(TB_TOP)),$(TB_FILES),$(TB_PARAMS_$@),$(or $(TB_MODULE_$@),$(TB_MODULE)),$(or $(TB_DUT_$@),$(TB_DUT)),$(SEED))

endif
