# =============================================================================
# test.mk : transform engine tests
# =============================================================================

TB_TOP           := tb_chest_engine
TB_MODULE        := test_chest_engine
TB_DUT           := vz_chest_engine
TB_RUNS          ?= small large
TB_FILES         := rtl/common/vz_ram_sp.v \
                    rtl/common/vz_ram_dp.v \
                    rtl/macros/fakeram7_2048x39.v \
                    rtl/macros/fakeram7_256x32.v \
                    rtl/macros/fakeram7_64x256.v \
                    rtl/fft/vz_fft_twiddle_rom.v \
                    rtl/fft/vz_fft_halve.v \
                    rtl/fft/vz_fft_delay_rf.v \
                    rtl/fft/vz_fft_delay_sp.v \
                    rtl/fft/vz_fft_stage.v \
                    rtl/fft/vz_fft_twiddle.v \
                    rtl/chest/vz_chest_engine_pair.v \
                    rtl/chest/vz_chest_engine.v \
                    dv/sva/vz_common_sva.sv \
                    dv/sva/vz_chest_engine_sva.sv \
                    dv/unit/chest_engine/tb_chest_engine.sv
TB_PARAMS_small  := NUM_ANT=2 LOG2_NMAX=11
TB_PARAMS_large  := NUM_ANT=4 LOG2_NMAX=12
