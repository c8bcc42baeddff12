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
                     rtl/acq/vz_acq_ref.v \
                     rtl/acq/vz_acq_dcrun.v \
                     rtl/acq/vz_acq_ant.v \
                     rtl/acq/vz_acq_wvec.v \
                     rtl/acq/vz_acq.v \
                     dv/sva/vz_acq_sva.sv \
                     dv/unit/acq/tb_acq.sv
TB_PARAMS_small   := NUM_ANT=2 LOG2_NMAX=11
TB_PARAMS_large   := NUM_ANT=4 LOG2_NMAX=12

# Parts of a run start in parallel; the search sweeps are most of each run
TB_PARTS_small          := sweep gear cfo
TB_PART_small_sweep     := search_sweep
TB_PART_small_gear      := sweep_through_search_gear
TB_PART_small_cfo       := coarse_cfo_noiseless
TB_PARTS_large          := sweep gear cfo
TB_PART_large_sweep     := search_sweep
TB_PART_large_gear      := sweep_through_search_gear
TB_PART_large_cfo       := coarse_cfo_noiseless
