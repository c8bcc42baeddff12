# =============================================================================
# test.mk : input stage tests
# =============================================================================

TB_TOP            := tb_input
TB_MODULE         := test_input
TB_DUT            := vz_input
TB_RUNS           := small large
TB_FILES          := rtl/common/vz_cordic.v \
                     rtl/input/vz_input_align.v \
                     rtl/input/vz_input_dc.v \
                     rtl/input/vz_input_dcrom.v \
                     rtl/input/vz_input_dcrot.v \
                     rtl/input/vz_input_dcwin.v \
                     rtl/input/vz_input_power.v \
                     rtl/input/vz_input_derot.v \
                     rtl/input/vz_input.v \
                     dv/sva/vz_cordic_sva.sv \
                     dv/sva/vz_input_sva.sv \
                     dv/unit/input/tb_input.sv
TB_PARAMS_small   := NUM_ANT=2 LOG2_NMAX=11
TB_PARAMS_large   := NUM_ANT=4 LOG2_NMAX=12
