# =============================================================================
# test.mk : combiner tests
# =============================================================================

TB_TOP           := tb_mrc
TB_MODULE        := test_mrc
TB_DUT           := vz_mrc
TB_RUNS          := large small
TB_FILES         := rtl/mrc/vz_mrc.v \
                    dv/sva/vz_mrc_sva.sv \
                    dv/unit/mrc/tb_mrc.sv
TB_PARAMS_large  := NUM_ANT=4
TB_PARAMS_small  := NUM_ANT=2
