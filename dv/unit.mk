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

.PHONY: all $(TB_RUNS)
all: $(TB_RUNS)
	$(PYTHON) $(ROOT)/dv/bin/check_results.py --unit $(UNIT) \
	  $(if $(SIM_FAIL_PATTERN),--fail-pattern '$(SIM_FAIL_PATTERN)') \
	  $(foreach r,$(TB_RUNS),$(BUILD)/$(SIM)_$(r)/results.xml)

# Line and branch coverage is counted by Verilator alone. The switch stays out
# of the environment, where cocotb would take it for Python code coverage.
ifeq ($(COVERAGE)-$(filter verilator,$(SIM)),1-)
$(error COVERAGE=1 needs SIM=verilator)
endif
unexport COVERAGE

ifeq ($(SIM),verilator)
$(TB_RUNS):
	$(PYTHON) $(ROOT)/dv/bin/run_verilator.py --root $(ROOT) \
	  --build $(BUILD)/$(SIM)_$@ --top $(or $(TB_TOP_$@),$(TB_TOP)) --module $(or $(TB_MODULE_$@),$(TB_MODULE)) \
	  --unit-dir $(ROOT)/$(UNIT_DIR) --seed $(SEED) $(if $(filter 1,$(COVERAGE)),--coverage) $(VERILATOR_EXTRA) \
	  $(if $(TB_SHARE_$@),--shared-build $(BUILD)/$(TB_SHARE_$@)) \
	  $(if $(TB_FILTER_$@),--filter '$(TB_FILTER_$@)') \
	  $(addprefix --param ,$(TB_PARAMS_$@)) $(addprefix --flist ,$(TB_FLISTS)) \
	  $(addprefix --file ,$(TB_FILES))
else
$(TB_RUNS):
	$(if $(TB_FILTER_$@),export COCOTB_TEST_FILTER='$(TB_FILTER_$@)' &&) \
	$(call tool_sim_cocotb,$(BUILD)/$(SIM)_$@,$(or $(TB_TOP_$@),$(TB_TOP)),$(TB_FILES),$(TB_PARAMS_$@),$(or $(TB_MODULE_$@),$(TB_MODULE)),$(or $(TB_DUT_$@),$(TB_DUT)),$(SEED))
endif
