# =============================================================================
# test.mk : top-level tests of the receiver
# =============================================================================

TB_TOP          := tb_top
TB_MODULE       := test_top
TB_DUT          := vz_ofdmrx
TB_RTL          := $(patsubst $(ROOT)/%,%,$(sort $(wildcard $(ROOT)/rtl/macros/*.v) \
                     $(filter-out $(ROOT)/rtl/top/%,$(wildcard $(ROOT)/rtl/*/vz_*.v)))) \
                   rtl/top/vz_ofdmrx.v
TB_FILES        := $(TB_RTL) \
                   $(patsubst $(ROOT)/%,%,$(sort $(wildcard $(ROOT)/dv/sva/vz_*_sva.sv))) \
                   dv/top/vz_tb_player.sv \
                   dv/top/vz_tb_ready.sv \
                   dv/top/vz_tb_capture.sv \
                   dv/top/vz_tb_win_capture.sv \
                   dv/top/vz_tb_axis_sva.sv \
                   dv/top/tb_top.sv

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# Each build is verilated once and its tests are split into three runs that
# make can start in parallel. The long runs (acquisition at every N and SNR)
# are started by make test-top-long.

TOP_GROUP_chain   := (chain_|hard_decisions|acquisition_from_search|evm_n)
TOP_GROUP_control := (enabled_antennas|reset_mid|reconfiguration_run|throughput|commit_race)
TOP_GROUP_channel := (drift_|signal_loss|delay_spread|qam1024|frame_skip)
TOP_GROUP_long    := acquisition_from_search

TOP_BUILDS  := small large
TOP_GROUPS  := chain control channel
TB_RUNS     := $(foreach g,$(TOP_GROUPS),$(addsuffix _$(g),$(TOP_BUILDS)))
TOP_LONG    := $(addsuffix _long,$(TOP_BUILDS))

TB_PARAMS_small := NUM_ANT=2 LOG2_NMAX=11
TB_PARAMS_large := NUM_ANT=4 LOG2_NMAX=12

$(foreach b,$(TOP_BUILDS),$(foreach g,$(TOP_GROUPS) long, \
  $(eval TB_PARAMS_$(b)_$(g) := $(TB_PARAMS_$(b))) \
  $(eval TB_SHARE_$(b)_$(g)  := model_$(b)) \
  $(eval TB_FILTER_$(b)_$(g) := $(TOP_GROUP_$(g)))))

$(TOP_LONG): export VZ_TOP_LONG = 1
