# =============================================================================
# test.mk : subblock correlator tests
# =============================================================================

TB_TOP           := tb_sbc
TB_MODULE        := test_sbc
TB_MODULE_large  := test_sbc_large
TB_DUT           := vz_sbc
TB_RUNS          := small large
TB_FILES         := rtl/common/vz_ram_sp.v \
                    rtl/common/vz_cordic.v \
                    rtl/macros/fakeram7_2048x39.v \
                    rtl/macros/fakeram7_256x32.v \
                    rtl/macros/fakeram7_64x256.v \
                    rtl/sbc/vz_sbc_norm.v \
                    rtl/sbc/vz_sbc_dline.v \
                    rtl/sbc/vz_sbc_rgn.v \
                    rtl/sbc/vz_sbc_bank.v \
                    rtl/sbc/vz_sbc_hist.v \
                    rtl/sbc/vz_sbc_ref.v \
                    rtl/sbc/vz_sbc_thresh.v \
                    rtl/sbc/vz_sbc_confirm.v \
                    rtl/sbc/vz_sbc_floor.v \
                    rtl/sbc/vz_sbc_eval.v \
                    rtl/sbc/vz_sbc.v \
                    dv/sva/vz_sbc_sva.sv \
                    dv/unit/sbc/tb_sbc.sv
TB_PARAMS_small  := NUM_ANT=2 LOG2_NMAX=11
TB_PARAMS_large  := NUM_ANT=4 LOG2_NMAX=12

# Parts of a run start in parallel; the figures tests are most of the small run
TB_PARTS_small              := figures realizations
TB_PART_small_figures       := target_figures(?!_)
TB_PART_small_realizations  := target_figures_realizations
