# =============================================================================
# test.mk : acquisition tests
# =============================================================================

TB_TOP            := tb_acq
TB_MODULE         := test_acq
TB_DUT            := vz_acq
TB_RUNS           := small large
TB_FILES          := rtl/common/vz_cordic.v \
                     rtl/acq/vz_acq_sums.v \
                     rtl/acq/vz_acq_metric.v \
                     rtl/acq/vz_acq_plateau.v \
                     rtl/acq/vz_acq_check.v \
                     rtl/acq/vz_acq_cfo.v \
                     rtl/acq/vz_acq.v \
                     dv/sva/vz_acq_sva.sv \
                     dv/unit/acq/tb_acq.sv
TB_PARAMS_small   := NUM_ANT=2 LOG2_NMAX=11
TB_PARAMS_large   := NUM_ANT=4 LOG2_NMAX=12
