# =============================================================================
# test.mk : pipelined CORDIC tests
# =============================================================================

TB_TOP           := vz_cordic
TB_MODULE        := test_cordic
TB_DUT           := vz_cordic
TB_RUNS          := base wide
TB_FILES         := rtl/common/vz_cordic.v \
                    dv/sva/vz_cordic_sva.sv
TB_PARAMS_base   := IN_W=18 ANGLE_W=16 STAGES=16
TB_PARAMS_wide   := IN_W=24 ANGLE_W=20 STAGES=20
