# =============================================================================
# flow.mk : synthesis, layout and equivalence targets
# =============================================================================

ROOT             ?= $(abspath .)
PYTHON           ?= python3
GATESYN          ?= gatesyn
LAYPNR           ?= laypnr
EQCHECK          ?= eqcheck
POPPY            ?= poppy
FLOW_HOME        ?= /opt/orfs/flow
NUM_CORES        ?= 4

FLOW_DIR         := $(ROOT)/build/flow
FLOW_SYNTH_DIR   := $(ROOT)/build/synth
FLOW_SDC         := $(ROOT)/syn/vz_ofdmrx.sdc

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
BUILD            ?= small
FLOW_PARAMS_small = NUM_ANT=2 LOG2_NMAX=11
FLOW_PARAMS_large = NUM_ANT=4 LOG2_NMAX=12

# Every unit of the small build is laid out apart, from one config and SDC
PNR_UNITS        ?= vz_input vz_sbc vz_acq vz_seq vz_win vz_fft vz_chest vz_mrc \
                    vz_demap vz_obuf vz_report vz_regs vz_stats vz_irq

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
FLOW_ASAP7_LIB   := $(FLOW_HOME)/platforms/asap7/lib/NLDM
FLOW_ASAP7_SIM   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
FLOW_MACROS      := fakeram7_2048x39 fakeram7_256x32 fakeram7_64x256 fakeregfile_128x64
FLOW_MACRO_LIBS  := $(foreach m,$(FLOW_MACROS),$(FLOW_ASAP7_LIB)/$(m).lib)

# Slow corner, standard cells first: the first library sets the time unit
FLOW_WC_GROUPS   := AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                    OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                    SIMPLE_RVT_SS_nldm_211120.lib.gz
FLOW_WC_LIBS     := $(foreach g,$(FLOW_WC_GROUPS),$(FLOW_ASAP7_LIB)/asap7sc7p5t_$(g)) \
                    $(FLOW_MACRO_LIBS)

# The platform's cells kept out of the layout are kept out of synthesis too
FLOW_DONT_USE    := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# $(call flow_synth,top,file list,params,out dir)
define flow_synth
mkdir -p $(4) && \
  SYN_TOP=$(1) SYN_FLIST=$(2) SYN_PARAMS="$(3)" SYN_LIBS="$(FLOW_WC_LIBS)" \
  SYN_SDC=$(FLOW_SDC) SYN_OUT=$(4) SYN_THREADS=$(NUM_CORES) \
  SYN_DONT_USE="$(FLOW_DONT_USE)" SYN_MACROS="$(FLOW_MACROS)" \
  $(GATESYN) $(ROOT)/tools/synth.tcl > $(4)/synth.rpt 2> $(4)/synth.log; \
  status=$$?; grep -h "FLOW-04[02]" $(4)/synth.log; \
  if grep -q "FLOW-042" $(4)/synth.log; then \
    echo "synthesis relaxed the clock (FLOW-042): mend the far-missing path first"; status=1; fi; \
  test $$status -eq 0 || { tail -20 $(4)/synth.log; exit 1; }
endef

.PHONY: synth synth-small synth-gate gate-top gate-top-netlist gate-top-reset gate-top-frame \
        gate-top-flat gate-top-event synth-unit synth-unit-list pnr pnr-unit pnr-report pnr-payload gate-unit

# -----------------------------------------------------------------------------
# Full build
# -----------------------------------------------------------------------------
synth:
	@test -f $(ROOT)/rtl/vz_ofdmrx_large.f || { echo "synth: rtl/vz_ofdmrx_large.f is missing"; exit 1; }
	@$(call flow_synth,vz_ofdmrx_large,$(ROOT)/rtl/vz_ofdmrx_large.f,,$(FLOW_SYNTH_DIR)/large)
	$(PYTHON) $(ROOT)/tools/flow_report.py synth $(FLOW_SYNTH_DIR)/large

# The small build as a whole, for the gate-level top-level run
synth-small:
	@test -f $(ROOT)/rtl/vz_ofdmrx_small.f || { echo "synth-small: rtl/vz_ofdmrx_small.f is missing"; exit 1; }
	@$(call flow_synth,vz_ofdmrx_small,$(ROOT)/rtl/vz_ofdmrx_small.f,,$(FLOW_SYNTH_DIR)/small)
	$(PYTHON) $(ROOT)/tools/flow_report.py synth $(FLOW_SYNTH_DIR)/small

# The synthesized full build from X through reset
synth-gate:
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) gate-unit UNIT=vz_ofdmrx_large \
	  BUILD=large GATE_NETLIST=$(FLOW_SYNTH_DIR)/large/vz_ofdmrx_large.v
	@grep "GATE \(unknown\|summary\)" $(FLOW_DIR)/large/vz_ofdmrx_large/gate/gate.log; \
	  grep -q "GATE summary .* unknown_control 0 " $(FLOW_DIR)/large/vz_ofdmrx_large/gate/gate.log

# -----------------------------------------------------------------------------
# One unit
# -----------------------------------------------------------------------------
FLOW_UNIT_DIR     = $(FLOW_DIR)/$(BUILD)/$(UNIT)
FLOW_UNIT_LIST    = $(FLOW_UNIT_DIR)/unit.f

# The unit's own folder, the common wrappers and the macro models. A unit
# built from another unit's modules names that folder in FLOW_UNIT_DIRS_<unit>.
FLOW_UNIT_DIRS_vz_chest_engine := rtl/fft
FLOW_UNIT_DIRS_vz_chest_dft    := rtl/fft

synth-unit-list:
	@test -n "$(UNIT)" || { echo "UNIT is not set"; exit 1; }
	@src=$$(ls $(ROOT)/rtl/*/$(UNIT).v 2>/dev/null | head -1); \
	  test -n "$$src" || { echo "no rtl/*/$(UNIT).v"; exit 1; }; \
	  dir=$$(dirname $$src); mkdir -p $(FLOW_UNIT_DIR); \
	  { echo "+incdir+$(ROOT)/rtl/include"; ls $$dir/*.v; \
	    $(foreach d,$(FLOW_UNIT_DIRS_$(UNIT)),ls $(ROOT)/$(d)/*.v;) \
	    test "$$dir" = "$(ROOT)/rtl/common" || ls $(ROOT)/rtl/common/*.v; \
	    ls $(ROOT)/rtl/macros/*.v; } > $(FLOW_UNIT_LIST); \
	  params=""; \
	  for p in $(FLOW_PARAMS_$(BUILD)); do \
	    grep -q "parameter *$${p%%=*}\b" $$src && params="$$params $$p"; \
	  done; echo "$$params" > $(FLOW_UNIT_DIR)/params

synth-unit: synth-unit-list
	@$(call flow_synth,$(UNIT),$(FLOW_UNIT_LIST),$$(cat $(FLOW_UNIT_DIR)/params),$(FLOW_UNIT_DIR)/syn)

# -----------------------------------------------------------------------------
# Layout of the small build, unit by unit
# -----------------------------------------------------------------------------
# Each unit runs to the end even when another fails; the report decides.
pnr:
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-unit UNIT=$$unit BUILD=small \
	    || echo "pnr-unit $$unit: stopped"; \
	done
	$(PYTHON) $(ROOT)/tools/flow_report.py pnr $(FLOW_DIR)/small $(PNR_UNITS)

pnr-report:
	$(PYTHON) $(ROOT)/tools/flow_report.py pnr $(FLOW_DIR)/small $(PNR_UNITS)

# Table of the unknown payload outputs for syn/results.rst, from the gate logs
pnr-payload:
	@$(PYTHON) $(ROOT)/tools/flow_report.py payload $(FLOW_DIR)/small $(PNR_UNITS)

FLOW_ORFS_DIR     = $(FLOW_UNIT_DIR)/orfs
FLOW_ORFS_RESULTS = $(FLOW_ORFS_DIR)/results/asap7/$(UNIT)/base

pnr-unit: BUILD = small
pnr-unit:
	rm -rf $(FLOW_UNIT_DIR)
	mkdir -p $(FLOW_UNIT_DIR)
	date +%s > $(FLOW_UNIT_DIR)/time.start
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-unit UNIT=$(UNIT) BUILD=small
	date +%s > $(FLOW_UNIT_DIR)/time.synth
	@echo "layout of $(UNIT) in $(FLOW_ORFS_DIR)"
	@cd $(FLOW_UNIT_DIR) && env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS -u MAKEOVERRIDES \
	  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/pnr/config.mk \
	    OPENROAD_EXE=$$(which $(LAYPNR)) DESIGN_NAME=$(UNIT) \
	    PNR_NETLIST=$(FLOW_UNIT_DIR)/syn/$(UNIT).v WORK_HOME=$(FLOW_ORFS_DIR) \
	    NUM_CORES=$(NUM_CORES) finish > $(FLOW_UNIT_DIR)/orfs.log 2>&1; \
	  echo $$? > $(FLOW_UNIT_DIR)/orfs.rc
	date +%s > $(FLOW_UNIT_DIR)/time.layout
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) eq-unit UNIT=$(UNIT) BUILD=small
	date +%s > $(FLOW_UNIT_DIR)/time.eq
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) gate-unit UNIT=$(UNIT) BUILD=small
	date +%s > $(FLOW_UNIT_DIR)/time.gate

# -----------------------------------------------------------------------------
# Routed netlist against the RTL
# -----------------------------------------------------------------------------
# eqcheck refuses inputs in its working folder and paths through links, so
# the inputs are copied one folder below a real one.
FLOW_EQ_DIR = $(FLOW_UNIT_DIR)/eq

.PHONY: eq-unit
eq-unit:
	rm -rf $(FLOW_EQ_DIR) && mkdir -p $(FLOW_EQ_DIR)/in
	@test -f $(FLOW_ORFS_RESULTS)/6_final.v || { echo "eq-unit: no routed netlist" > $(FLOW_EQ_DIR)/eq.log; echo 5 > $(FLOW_EQ_DIR)/eq.rc; exit 0; }
	cp $(FLOW_ORFS_RESULTS)/6_final.v $(FLOW_EQ_DIR)/in/net.v
	cp -r $(FLOW_UNIT_DIR)/syn/stages $(FLOW_EQ_DIR)/in/stages
	@$(GATESYN) ref --top $(UNIT) $(foreach l,$(FLOW_WC_LIBS),--lib $(l)) $(foreach m,$(FLOW_MACROS),--blackbox $(m)) \
	  $$(for p in $$(cat $(FLOW_UNIT_DIR)/params); do echo -G$$p; done) -F $(FLOW_UNIT_LIST) \
	  --findings $(FLOW_EQ_DIR)/in/ref.findings -o $(FLOW_EQ_DIR)/in/ref.v > $(FLOW_EQ_DIR)/ref.log 2>&1 \
	  || { echo 4 > $(FLOW_EQ_DIR)/eq.rc; exit 0; }
	@$(PYTHON) $(ROOT)/tools/flow_report.py eqjob $(FLOW_EQ_DIR) $(UNIT) "$(FLOW_WC_LIBS)"
	cd $(FLOW_EQ_DIR) && $(EQCHECK) --config job.yaml > eq.log 2>&1; echo $$? > $(FLOW_EQ_DIR)/eq.rc

# -----------------------------------------------------------------------------
# Gate-level reset from X
# -----------------------------------------------------------------------------
# The routed netlist, or the synthesized one where layout did not finish,
# runs with the platform's cell models and no specify blocks. GATE_NETLIST
# names another netlist of the unit.
FLOW_GATE_DIR = $(FLOW_UNIT_DIR)/gate
GATE_NETLIST ?=

gate-unit:
	rm -rf $(FLOW_GATE_DIR) && mkdir -p $(FLOW_GATE_DIR)
	@net=$(FLOW_ORFS_RESULTS)/6_final.v; test -f $$net || net=$(FLOW_UNIT_DIR)/syn/$(UNIT).v; \
	  test -z "$(GATE_NETLIST)" || net=$(abspath $(GATE_NETLIST)); \
	  echo $$net > $(FLOW_GATE_DIR)/netlist; \
	  $(PYTHON) $(ROOT)/syn/gate_reset_tb.py --top $(UNIT) --netlist $$net --out $(FLOW_GATE_DIR)/tb_gate.sv && \
	  cd $(FLOW_GATE_DIR) && $(POPPY) sim tb_gate.sv $$net $(FLOW_ASAP7_SIM)/*RVT*.v $(FLOW_ASAP7_SIM)/empty.v \
	    $(ROOT)/rtl/macros/*.v --top tb_gate --timescale 1ns/1ps -nospecify > gate.log 2>&1; \
	  echo $$? > $(FLOW_GATE_DIR)/gate.rc

# -----------------------------------------------------------------------------
# Small build as a whole at gate level
# -----------------------------------------------------------------------------
# The synthesized netlist runs from X through reset on the event simulator,
# then the short top-level test runs on it in the top-level harness, with the
# macro models and the platform's cell models.
GATE_TOP_NETLIST  = $(FLOW_SYNTH_DIR)/small/vz_ofdmrx_small.v
GATE_TOP_RESET    = $(FLOW_DIR)/small/vz_ofdmrx_small/gate/gate.log
GATE_TOP_HARNESS  = dv/top/vz_tb_player.sv dv/top/vz_tb_ready.sv dv/top/vz_tb_capture.sv \
                    dv/top/vz_tb_win_capture.sv dv/top/vz_tb_axis_sva.sv \
                    dv/top/vz_ofdmrx_gate.sv dv/top/tb_top.sv
GATE_TOP_CELLS    = $(wildcard $(FLOW_ASAP7_SIM)/*RVT*.v) $(FLOW_ASAP7_SIM)/empty.v \
                    $(wildcard $(ROOT)/rtl/macros/*.v)

gate-top: gate-top-reset gate-top-frame

gate-top-netlist:
	@test -f $(GATE_TOP_NETLIST) || $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-small

gate-top-reset: gate-top-netlist
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) gate-unit UNIT=vz_ofdmrx_small \
	  BUILD=small GATE_NETLIST=$(GATE_TOP_NETLIST)
	@grep "GATE \(unknown control\|summary\)" $(GATE_TOP_RESET)
	@grep -q "GATE summary .* unknown_control 0 " $(GATE_TOP_RESET) || \
	  { echo "gate-top: control outputs unknown after reset"; exit 1; }

# The event simulator was measured at under two cycles a second on the whole
# netlist, so the one-frame test runs under Verilator, two-state from random
# register values. Verilator did not finish translating the netlist with the
# platform's cell models, nor with cell modules read from the Liberty files,
# so the netlist is first flattened onto the cells' Liberty functions, and
# only the harness signals are public. The model is compiled at -O0 because
# its 395 C++ files took about 28 s each at -O1 on two jobs.
GATE_TOP_FRAME_DIR  = $(FLOW_DIR)/small/top_frame
GATE_TOP_FLAT       = $(FLOW_DIR)/small/flat/vz_ofdmrx_small_flat.v
GATE_TOP_FRAME_ARGS = --public-config dv/top/tb_top_public.vlt --build-arg=--public-params \
                      --build-arg=--output-split --build-arg=20000 \
                      --build-arg=--output-split-cfuncs --build-arg=2000 \
                      --build-arg=-CFLAGS --build-arg=-O0

# Flattening takes several minutes, so it is redone only for a newer netlist
gate-top-flat: gate-top-netlist
	@test $(GATE_TOP_FLAT) -nt $(GATE_TOP_NETLIST) -a $(GATE_TOP_FLAT) -nt $(ROOT)/syn/gate_flatten.tcl || { \
	  mkdir -p $(dir $(GATE_TOP_FLAT)) && rm -f $(GATE_TOP_FLAT) && \
	  cd $(dir $(GATE_TOP_FLAT)) && TMPDIR=/tmp FLAT_TOP=vz_ofdmrx_small FLAT_NETLIST=$(GATE_TOP_NETLIST) \
	  FLAT_LIBS="$(filter-out $(FLOW_MACRO_LIBS),$(FLOW_WC_LIBS))" \
	  FLAT_MACROS="$(wildcard $(ROOT)/rtl/macros/*.v)" FLAT_OUT=$(GATE_TOP_FLAT) \
	  yosys -c $(ROOT)/syn/gate_flatten.tcl > flat.log 2>&1 || { tail -5 flat.log; rm -f $(GATE_TOP_FLAT); exit 1; }; }

gate-top-frame: gate-top-flat
	rm -rf $(GATE_TOP_FRAME_DIR)
	@start=$$(date +%s); \
	  $(PYTHON) $(ROOT)/dv/bin/run_verilator.py --root $(ROOT) --build $(GATE_TOP_FRAME_DIR) \
	    --top tb_top --module test_gate --unit-dir $(ROOT)/dv/top --seed $(SEED) \
	    --param NUM_ANT=2 --param LOG2_NMAX=11 --build-jobs $(NUM_CORES) $(GATE_TOP_FRAME_ARGS) \
	    $(addprefix --file ,$(GATE_TOP_HARNESS) $(GATE_TOP_FLAT) $(wildcard $(ROOT)/rtl/macros/*.v)) \
	    > $(FLOW_DIR)/small/top_frame.log 2>&1; \
	  echo "gate-top-frame: $$(( $$(date +%s) - start )) s wall"
	$(PYTHON) $(ROOT)/dv/bin/check_results.py --unit top $(GATE_TOP_FRAME_DIR)/results.xml

# The same test on the event simulator from X, stopped after GATE_TOP_EVENT_PS
GATE_TOP_EVENT_DIR = $(FLOW_DIR)/small/top_event
GATE_TOP_EVENT_PS ?= 3000000

gate-top-event: gate-top-netlist
	rm -rf $(GATE_TOP_EVENT_DIR) && mkdir -p $(GATE_TOP_EVENT_DIR)
	cd $(GATE_TOP_EVENT_DIR) && \
	  COCOTB_TEST_MODULES=test_gate COCOTB_TOPLEVEL=tb_top COCOTB_RANDOM_SEED=$(SEED) \
	  PYGPI_PYTHON_BIN=$(PYTHON) GPI_USERS="$(COCOTB_GPI)" \
	  PYTHONPATH=$(ROOT)/dv/model:$(ROOT)/dv/common:$(ROOT)/dv/top:$$PYTHONPATH \
	  $(POPPY) sim $(addprefix $(ROOT)/,$(GATE_TOP_HARNESS)) $(GATE_TOP_NETLIST) $(GATE_TOP_CELLS) \
	    --top tb_top -I$(ROOT)/rtl/include -GNUM_ANT=2 -GLOG2_NMAX=11 \
	    --timescale 1ns/1ps --seed $(SEED) -nospecify -timeout $(GATE_TOP_EVENT_PS) \
	    -vpi $(COCOTB_VPI) > sim.log 2>&1; \
	  echo $$? > sim.rc
	@grep -m 4 -A 1 "$(SIM_FAIL_PATTERN)" $(GATE_TOP_EVENT_DIR)/sim.log || true
	$(PYTHON) $(ROOT)/dv/bin/check_results.py --unit top --fail-pattern '$(SIM_FAIL_PATTERN)' \
	  $(GATE_TOP_EVENT_DIR)/results.xml
