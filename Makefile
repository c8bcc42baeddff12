# =============================================================================
# Makefile : lint, test, elaboration and sign-off targets
# =============================================================================

ROOT    := $(abspath .)
# The interpreter is named by its absolute path and handed to every sub-make
# and copy, because the simulator's embedded Python finds the venv's packages
# only through that path.
ifndef PYTHON
PYTHON  := $(or $(wildcard $(ROOT)/build/venv/bin/python),$(shell python3 -c 'import sys; print(sys.executable)'))
endif
export PYTHON
SIM     ?= event
SEED    ?= 1

include tools/tools.mk
include tools/flow.mk
include dv/coverage.mk
include formal/formal.mk
include dv/mutants/mutants.mk

.DEFAULT_GOAL := all

UNITS   := $(patsubst dv/unit/%/test.mk,%,$(wildcard dv/unit/*/test.mk)) top

.PHONY: all lint test elab test-model study-acq study-check study-sbc study-chest study-dc study-dft study-seed study-track study-commit study-win-drift study-noisi-schedule study-noisi-move study-weights study-weights-release study-weights-rtl study-wts test-top-long study-combining-loss study-seed-class study-dc-ratio study-dc-ratio-cases study-seed-chain study-cfo-weights $(addprefix test-,$(UNITS)) study-seed-lag check-seed-spec study-antenna-weights

BUILDS  := large small

all: lint test elab

# -----------------------------------------------------------------------------
# Unit and top-level tests
# -----------------------------------------------------------------------------
# The top-level selection runs under Verilator: the event simulator takes
# about five times as long on it, past the time budget of a landing.
TOP_SIM ?= verilator
sim_of   = $(if $(filter top,$(1)),$(TOP_SIM),$(SIM))

# Every unit runs even when one fails; the summary gives the closing count
# and fails the target on any failure it finds.
# The units start longest first, as measured by make test.
TEST_FIRST := top sbcwin chest sbc win acq fft obuf
TEST_ORDER := $(filter $(UNITS),$(TEST_FIRST)) $(filter-out $(TEST_FIRST),$(UNITS))

test:
	rm -rf build/test/*/$(SIM)_* build/test/top/$(TOP_SIM)_*
	$(MAKE) -k --no-print-directory $(addprefix test-,$(TEST_ORDER)) test-model; \
	  status=$$?; $(PYTHON) dv/bin/summary.py --sim $(SIM) \
	  $(if $(SIM_FAIL_PATTERN),--fail-pattern '$(SIM_FAIL_PATTERN)') model $(filter-out top,$(UNITS)) \
	  top@$(TOP_SIM) || status=1; exit $$status

# Reference model self-tests, judged against the known-failure list like
# the units. A missing or empty results file still fails.
test-model:
	rm -rf build/test/model/$(SIM)_pytest
	mkdir -p build/test/model/$(SIM)_pytest
	-cd dv/model && $(PYTHON) -m pytest -q -p no:cacheprovider tests ../top/test_scoreboard.py \
	  --junitxml=$(ROOT)/build/test/model/$(SIM)_pytest/results.xml
	$(PYTHON) dv/bin/check_results.py --unit model build/test/model/$(SIM)_pytest/results.xml

# The top-level selection keeps Verilator's coverage on, so that make coverage
# takes its data instead of running it a second time.
TOP_COVERAGE ?= 1
cov_of   = $(if $(and $(filter top,$(1)),$(filter verilator,$(TOP_SIM))),COVERAGE=$(TOP_COVERAGE))

$(addprefix test-,$(UNITS)): test-%:
	$(MAKE) --no-print-directory -f dv/unit.mk ROOT=$(ROOT) UNIT=$* SIM=$(call sim_of,$*) SEED=$(SEED) \
	  $(call cov_of,$*)

# DC removal gears against acquisition and the signal's own content, and the
# DC tests of search runs and the removal measured over the FFT windows in
# lock (model only)
study-dc:
	$(PYTHON) dv/unit/input/dc_gear_study.py
	$(PYTHON) dv/unit/input/dc_pulse_study.py
	$(PYTHON) dv/unit/input/dc_share_study.py
	$(PYTHON) dv/unit/input/dc_window_study.py

# Run test of the largest half-window sample sum against the largest
# correlation, chosen and measured on separate draws (model only)
study-dc-ratio:
	$(PYTHON) dv/unit/acq/dc_ratio_study.py

# Failing cases of the run test on fresh draws: weak pulses, lengthened noise
# runs, noise-alone rates and runs the share keeps (model only)
study-dc-ratio-cases:
	$(PYTHON) dv/unit/acq/dc_ratio_review.py

# Coarse CFO source level of the acquisition on held-out streams (model only)
study-acq:
	$(PYTHON) dv/unit/acq/cfo_rule_study.py

# Lost-schedule rule of the preamble check on held-out locks (model only)
study-check:
	$(PYTHON) dv/unit/acq/check_position_study.py

# ISI-end rules of the correlator on 100 channel realizations (model only)
study-sbc:
	$(PYTHON) dv/unit/sbc/isi_rule_study.py

# Rate-seed gate constants of the channel estimator on held-out realizations (model only)
study-seed:
	$(PYTHON) dv/unit/chest/seed_gate_study.py
	$(PYTHON) dv/unit/chest/seed_gate_study.py --check --small

# Seed lag: its choice, the offset cases and the cells the lag buffer holds (model only)
study-seed-lag:
	$(PYTHON) dv/unit/chest/seed_lag_study.py --choose
	$(PYTHON) dv/unit/chest/seed_lag_study.py
	$(PYTHON) dv/unit/chest/seed_lag_study.py --small

# Rate seeds of the estimator model, field by field, against the seed rules of the specification (model only)
check-seed-spec:
	$(PYTHON) dv/unit/chest/seed_spec_check.py

# Slope-seed gate constants by antenna count and the first-frame gear of the slope loop (model only)
study-seed-class:
	$(PYTHON) dv/unit/chest/seed_class_study.py
	$(PYTHON) dv/unit/chest/seed_class_study.py --margin
	$(PYTHON) dv/unit/chest/seed_class_study.py --gear
	$(PYTHON) dv/unit/chest/seed_gear_check.py

# Slope-seed gate on the chain noise of Sd, one pair of constants (model only)
study-seed-chain:
	$(PYTHON) dv/unit/chest/seed_chain_study.py

# Usable-symbol gate of the channel estimator's trackers on held-out realizations (model only)
study-track:
	$(PYTHON) dv/unit/chest/track_gate_study.py

# Pilot commit test of the channel estimator on held-out realizations (model only)
study-commit:
	$(PYTHON) dv/unit/chest/pilot_commit_study.py

# Linear and cubic frequency interpolation on the two-path test channel (model only)
study-chest:
	$(PYTHON) dv/unit/chest/interp_study.py

# Margins and edge band of the DFT interpolation on held-out realizations (model only)
study-dft:
	$(PYTHON) dv/unit/chest/dft_study.py

# Window drift at L = B without an ISI-free region (window bench, injected estimates)
study-win-drift:
	$(MAKE) --no-print-directory -f dv/unit.mk ROOT=$(ROOT) UNIT=win SIM=$(SIM) SEED=$(SEED) \
	  TB_MODULE=noisi_drift_study TB_RUNS=small TB_PARTS_small= BUILD=$(ROOT)/build/study/win
	cat build/study/win/$(SIM)_small/noisi_drift_study.txt

# Schedule moves, refined lock step and loss of lock without an ISI-free region (model only)
study-noisi-schedule:
	$(PYTHON) dv/unit/win/noisi_schedule_study.py
	$(PYTHON) dv/unit/win/noisi_schedule_cases.py

# lock-step bound and grid-referenced prefix end, model only
study-noisi-move:
	$(PYTHON) dv/unit/win/noisi_move_study.py

# Antenna weights of acquisition and correlator: listed case, selection and target runs (model only)
WEIGHT_PARTS ?= case select target
WEIGHT_ROUND ?= 2
study-weights:
	$(PYTHON) dv/top/weight_study.py --round $(WEIGHT_ROUND) $(addprefix --part ,$(WEIGHT_PARTS))

# Combining loss after the FFT with estimates set to their ideals: listed case and loop draws (model only)
COMBINING_DRAWS ?= 98000 98200
study-combining-loss:
	$(PYTHON) dv/top/combining_loss_study.py
	$(PYTHON) dv/top/combining_loss_study.py --draws $(COMBINING_DRAWS)

# Release sums beside a weak best antenna: noisier, weak-channel and silent antennas (model only)
study-weights-release:
	$(PYTHON) dv/top/weight_study.py --part release

# The closed-loop model of study-weights against the RTL on the listed noisy-antenna case
WEIGHT_BUILD ?= small
study-weights-rtl:
	$(MAKE) --no-print-directory test-top TB_MODULE=probe_combining TB_RUNS=$(WEIGHT_BUILD) \
	  TB_PARTS_$(WEIGHT_BUILD)= TB_FILTER_$(WEIGHT_BUILD)=probe TOP_COVERAGE=0
	$(PYTHON) dv/top/weight_study.py --part rtl --build $(WEIGHT_BUILD) \
	  --probe build/test/top/verilator_$(WEIGHT_BUILD)/probe_combining.pkl

# SNR-aware antenna weights: causes of the earlier rule, selection draws, target
# draws, then the failing cases of the rule (model only)
WTS_PARTS ?= causes select target
study-wts:
	$(PYTHON) dv/top/wts_study.py $(addprefix --part ,$(WTS_PARTS))
	$(PYTHON) dv/top/wts_cases.py

# CFO weights from the reference group and the estimator: selection draws, then target draws (model only)
CFO_WEIGHT_PARTS ?= select target
study-cfo-weights:
	$(PYTHON) dv/top/cfo_weight_study.py $(addprefix --part ,$(CFO_WEIGHT_PARTS))

# Antenna measures through the closed loop: held-out case draws, the top-level
# seeds, loop draws and the fading case (model only)
ANTENNA_WEIGHT_PARTS ?= held target loop fade
study-antenna-weights:
	$(PYTHON) dv/unit/acq/antenna_weight_study.py $(addprefix --part ,$(ANTENNA_WEIGHT_PARTS))

# Acquisition at every N and SNR on both builds, outside the CI selection
test-top-long:
	rm -rf build/test/top/$(TOP_SIM)_*_long
	$(MAKE) --no-print-directory -f dv/unit.mk ROOT=$(ROOT) UNIT=top SIM=$(TOP_SIM) SEED=$(SEED) \
	  'TB_RUNS=small_long large_long'

# -----------------------------------------------------------------------------
# Lint of both builds (waivers with reasons in rtl/lint/verilator.vlt)
# -----------------------------------------------------------------------------
lint: $(addprefix lint-,$(BUILDS)) lint-dft

$(addprefix lint-,$(BUILDS)): lint-%:
	verilator --lint-only -Wall --top-module vz_ofdmrx_$* -Irtl/include \
	  rtl/lint/verilator.vlt -F rtl/vz_ofdmrx_$*.f
	slang --top vz_ofdmrx_$* -Irtl/include -Wextra -Werror -F rtl/vz_ofdmrx_$*.f

# -----------------------------------------------------------------------------
# Synthesis elaboration: no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS)) elab-dft

$(addprefix elab-,$(BUILDS)): elab-%:
	mkdir -p build/elab
	$(call tool_elab,vz_ofdmrx_$*,rtl/vz_ofdmrx_$*.f,,build/elab/$*.log) || \
	  { cat build/elab/$*.log; exit 1; }
	@echo "elab $*: clean"

# -----------------------------------------------------------------------------
# DFT estimate-set modules as standalone tops, both builds
# -----------------------------------------------------------------------------
DFT_TOPS   := vz_chest_dft_rot vz_chest_dft_fill vz_chest_dft_turn vz_chest_dft
DFT_SRCS   := $(addprefix rtl/,macros/fakeram7_2048x39.v macros/fakeram7_256x32.v \
                macros/fakeram7_64x256.v macros/fakeregfile_128x64.v common/vz_ram_dp.v \
                common/vz_ram_sp.v fft/vz_fft_stage.v fft/vz_fft_twiddle.v fft/vz_fft_twiddle_rom.v \
                fft/vz_fft_delay_rf.v fft/vz_fft_delay_sp.v fft/vz_fft_halve.v \
                chest/vz_chest_engine.v chest/vz_chest_engine_pair.v chest/vz_chest_sinrom.v \
                chest/vz_chest_dft_rot.v chest/vz_chest_dft_fill.v chest/vz_chest_dft_turn.v \
                chest/vz_chest_dft.v)
DFT_PARAMS_large := NUM_ANT=4 LOG2_NMAX=12
DFT_PARAMS_small := NUM_ANT=2 LOG2_NMAX=11
dft_params = $(if $(filter vz_chest_dft_rot,$(1)),,$(DFT_PARAMS_$(2)))

.PHONY: lint-dft elab-dft

lint-dft:
	@for build in $(BUILDS); do for top in $(DFT_TOPS); do \
	  params="$(DFT_PARAMS_large)"; [ $$build = small ] && params="$(DFT_PARAMS_small)"; \
	  [ $$top = vz_chest_dft_rot ] && params=""; \
	  verilator --lint-only -Wall --top-module $$top -Irtl/include $$(for p in $$params; do echo -G$$p; done) \
	    rtl/lint/verilator.vlt $(DFT_SRCS) || exit 1; \
	  slang --top $$top -Irtl/include -Wextra -Werror \
	    $$(for p in $$params; do echo -G $$p; done) $(DFT_SRCS) > /dev/null || exit 1; \
	  echo "lint $$build $$top: clean"; \
	done; done

elab-dft: $(foreach b,$(BUILDS),$(addprefix elab-dft-$(b)-,$(DFT_TOPS)))

build/elab/dft.f: Makefile
	mkdir -p build/elab
	printf '+incdir+$(ROOT)/rtl/include\n$(addprefix $(ROOT)/,$(DFT_SRCS))\n' | tr ' ' '\n' > $@

elab-dft-%: build/elab/dft.f
	$(eval build := $(word 1,$(subst -, ,$*)))
	$(eval top := $(patsubst $(build)-%,%,$*))
	$(call tool_elab,$(top),build/elab/dft.f,$(call dft_params,$(top),$(build)),build/elab/dft_$*.log) || \
	  { cat build/elab/dft_$*.log; exit 1; }
	@echo "elab $*: clean"

# -----------------------------------------------------------------------------
# Continuous integration
# -----------------------------------------------------------------------------
# .ci/run starts the long steps together, so that they share one job pool.
# Each step records its own exit status and time, and .ci/run judges them.
# The coverage report waits for make test, whose top-level runs it reads.
CI_STEP  := .ci/run step
CI_MAKE  := $(MAKE) --no-print-directory

.PHONY: ci-steps ci-test ci-mutants ci-coverage ci-coverage-report ci-formal

ci-steps: ci-test ci-mutants ci-coverage ci-formal ci-coverage-report

ci-test:
	+@$(CI_STEP) test $(CI_MAKE) test

ci-mutants:
	+@$(CI_STEP) mutants $(CI_MAKE) mutants

ci-coverage:
	+@$(CI_STEP) coverage $(CI_MAKE) -k $(addprefix coverage-run-,$(filter $(COVERAGE_UNIT_RUNS),$(TEST_ORDER)))

ci-formal:
	+@$(CI_STEP) formal $(CI_MAKE) formal

ci-coverage-report: ci-test ci-coverage
	+@$(CI_STEP) coverage-report sh -c \
	  '$(if $(filter top,$(COVERAGE_UNITS)),$(CI_MAKE) coverage-run-top && )$(CI_MAKE) coverage-report'
