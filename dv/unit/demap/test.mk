# =============================================================================
# test.mk : demapper tests
# =============================================================================

TB_TOP          := vz_demap
TB_MODULE       := test_demap
TB_DUT          := vz_demap
TB_RUNS         := small large
TB_FILES        := rtl/demap/vz_demap_lane.v \
                   rtl/demap/vz_demap.v \
                   dv/sva/vz_demap_sva.sv
TB_PARAMS_small :=
TB_PARAMS_large :=
