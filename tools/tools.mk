# =============================================================================
# tools.mk : simulator, synthesis and equivalence commands of the flow
# =============================================================================

POPPY      ?= poppy
GATESYN    ?= gatesyn
LAYPNR     ?= laypnr
EQCHECK    ?= eqcheck

# -----------------------------------------------------------------------------
# cocotb on the event simulator
# -----------------------------------------------------------------------------
COCOTB_VPI  = $(shell $(PYTHON) -m cocotb_tools.config --lib-name-path vpi icarus)
COCOTB_GPI  = $(shell $(PYTHON) -m cocotb_tools.config --libpython);$(shell $(PYTHON) -m cocotb_tools.config --pygpi-entry-point)

# Log text of a failed concurrent assertion, read by the results check
SIM_FAIL_PATTERN := ProcAssertFail

# $(call tool_sim_cocotb,build dir,top,files,params,python module,dut,seed)
define tool_sim_cocotb
mkdir -p $(1) && cd $(1) && rm -f results.xml && \
  COCOTB_TEST_MODULES=$(5) COCOTB_TOPLEVEL=$(2) COCOTB_RANDOM_SEED=$(7) \
  PYGPI_PYTHON_BIN=$(PYTHON) GPI_USERS="$(COCOTB_GPI)" \
  PYTHONPATH=$(ROOT)/dv/model:$(ROOT)/dv/common:$(ROOT)/$(UNIT_DIR):$$PYTHONPATH \
  $(POPPY) sim $(foreach f,$(TB_FLISTS),-F $(ROOT)/$(f)) $(addprefix $(ROOT)/,$(3)) --top $(2) -I$(ROOT)/rtl/include \
    $(addprefix -G,$(4)) $(TB_DEFINES) --timescale 1ns/1ps --seed $(7) \
    $(if $(6),--two-state=random:$(7) --two-state-module $(6)) \
    -vpi $(COCOTB_VPI) > sim.log 2>&1; echo $$? > sim.rc
endef

# -----------------------------------------------------------------------------
# Synthesis lint (elab target)
# -----------------------------------------------------------------------------
# $(call tool_elab,top,file list,params,log)
define tool_elab
$(GATESYN) lint --top $(1) --rules chip --no-latches -F $(2) $(addprefix -G,$(3)) > $(4) 2>&1
endef

# -----------------------------------------------------------------------------
# Tools that the continuous-integration run needs
# -----------------------------------------------------------------------------
# The including makefile keeps its own default goal
TOOLS_GOAL := $(.DEFAULT_GOAL)

.PHONY: tools-check
tools-check:
	@for tool in $(POPPY) $(GATESYN); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

.DEFAULT_GOAL := $(TOOLS_GOAL)
