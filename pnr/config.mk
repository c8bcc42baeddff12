# =============================================================================
# config.mk : layout settings shared by every unit
# =============================================================================

# The caller names the unit and its netlist:
#   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=<this file> \
#        DESIGN_NAME=<module> PNR_NETLIST=<netlist> WORK_HOME=<folder>

PNR_HOME              := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
PNR_ROOT              := $(patsubst %/,%,$(dir $(PNR_HOME)))

ifeq ($(strip $(DESIGN_NAME)),)
  $(error DESIGN_NAME names no unit)
endif
ifeq ($(strip $(PNR_NETLIST)),)
  $(error PNR_NETLIST names no netlist)
endif

export PLATFORM               = asap7
export DESIGN_NICKNAME        = $(DESIGN_NAME)

# -----------------------------------------------------------------------------
# Netlist and constraints
# -----------------------------------------------------------------------------
export SYNTH_NETLIST_FILES    = $(PNR_NETLIST)
export VERILOG_FILES          = $(PNR_NETLIST)
export SDC_FILE               = $(PNR_ROOT)/syn/vz_ofdmrx.sdc

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
PNR_MACROS                    = fakeram7_2048x39 fakeram7_256x32 fakeram7_64x256 \
                                fakeregfile_128x64

export ADDITIONAL_LEFS        = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS        = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO       = 2 2
export GDS_ALLOW_EMPTY        = fake.*

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# Setup is closed at the slow corner and hold at the fast one
export CORNER                 = WC
export CORNERS                = WC BC
export WC_LIB_FILES           = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES           = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION      ?= 40
export CORE_ASPECT_RATIO      = 1
export CORE_MARGIN            = 2
export PLACE_DENSITY         ?= 0.60

# -----------------------------------------------------------------------------
# Repair
# -----------------------------------------------------------------------------
# Hold is repaired with margin in picoseconds, because the parasitics
# extracted after detailed routing differ from the global-route estimate that
# repair works on, and small misses of under 1 ps remained without it.
export HOLD_SLACK_MARGIN      = 10

# In vz_chest a path into a RAM macro's write data missed hold by 2.3 ps after
# routing with the margin of 10, so that unit is repaired with 20.
ifeq ($(DESIGN_NAME),vz_chest)
export HOLD_SLACK_MARGIN      = 20
endif

# -----------------------------------------------------------------------------
# Sign-off figures
# -----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL  = $(PNR_HOME)/signoff.tcl
