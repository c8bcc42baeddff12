# =============================================================================
# test.mk : channel estimator and combiner tests
# =============================================================================

TB_TOP           := tb_chest
TB_MODULE        := test_chest
TB_DUT           := vz_chest
TB_RUNS          := large small
TB_FILES         := rtl/macros/fakeram7_2048x39.v \
                    rtl/macros/fakeram7_256x32.v \
                    rtl/macros/fakeram7_64x256.v \
                    rtl/macros/fakeregfile_128x64.v \
                    rtl/common/vz_ram_sp.v \
                    rtl/common/vz_ram_dp.v \
                    rtl/common/vz_cordic.v \
                    rtl/chest/vz_chest_sinrom.v \
                    rtl/chest/vz_chest_logrom.v \
                    rtl/chest/vz_chest_exprom.v \
                    rtl/chest/vz_chest_rcprom.v \
                    rtl/chest/vz_chest_wtrom.v \
                    rtl/chest/vz_chest_log2.v \
                    rtl/chest/vz_chest_frame.v \
                    rtl/chest/vz_chest_align.v \
                    rtl/chest/vz_chest_est.v \
                    rtl/chest/vz_chest_stats.v \
                    rtl/chest/vz_chest_seed.v \
                    rtl/chest/vz_chest_angle.v \
                    rtl/chest/vz_chest_noise.v \
                    rtl/chest/vz_chest_track.v \
                    rtl/chest/vz_chest_interp.v \
                    rtl/chest/vz_chest.v \
                    rtl/mrc/vz_mrc.v \
                    dv/sva/vz_chest_sva.sv \
                    dv/sva/vz_mrc_sva.sv \
                    dv/unit/chest/tb_chest.sv
TB_PARAMS_large  := NUM_ANT=4 LOG2_NMAX=12
TB_PARAMS_small  := NUM_ANT=2 LOG2_NMAX=11

# Parts of a run start in parallel; the drift and slope tests are the longest
TB_PARTS_large          := drift slope
TB_PART_large_drift     := clock_drift_second_order
TB_PART_large_slope     := dc_slope_pure_delay
TB_PARTS_small          := drift slope
TB_PART_small_drift     := clock_drift_second_order
TB_PART_small_slope     := dc_slope_pure_delay
