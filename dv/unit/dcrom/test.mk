# =============================================================================
# test.mk : window DC removal table tests
# =============================================================================

TB_TOP           := vz_input_dcrom
TB_MODULE        := test_dcrom
TB_DUT           := vz_input_dcrom
TB_RUNS          := default
TB_FILES         := rtl/input/vz_input_dcrom.v
