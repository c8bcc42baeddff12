# =============================================================================
# test.mk : top-level tests of the receiver
# =============================================================================

# The long selection (40-frame reconfiguration run, throughput at the largest
# N, acquisition at every N) runs with VZ_TOP_LONG=1 in the environment.

TB_TOP          := tb_top
TB_MODULE       := test_top
TB_DUT          := vz_ofdmrx
TB_RUNS         := small large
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
TB_PARAMS_small := NUM_ANT=2 LOG2_NMAX=11
TB_PARAMS_large := NUM_ANT=4 LOG2_NMAX=12
