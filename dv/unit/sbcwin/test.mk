# =============================================================================
# test.mk : correlator with window control, sequencer and registers
# =============================================================================

TB_TOP           := tb_sbcwin
TB_MODULE        := test_sbcwin
TB_RUNS          := small large
TB_FILES         := rtl/common/vz_ram_sp.v \
                    rtl/common/vz_ram_dp.v \
                    rtl/common/vz_fifo.v \
                    rtl/common/vz_cordic.v \
                    rtl/macros/fakeram7_2048x39.v \
                    rtl/macros/fakeram7_256x32.v \
                    rtl/macros/fakeram7_64x256.v \
                    rtl/regs/vz_regs.v \
                    rtl/regs/vz_regs_cfg.v \
                    rtl/seq/vz_seq.v \
                    rtl/win/vz_win_dec.v \
                    rtl/win/vz_win_place.v \
                    rtl/win/vz_win_sched.v \
                    rtl/win/vz_win_est.v \
                    rtl/win/vz_win_fwd.v \
                    rtl/win/vz_win.v \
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
                    dv/sva/vz_seq_sva.sv \
                    dv/sva/vz_win_sva.sv \
                    dv/unit/sbcwin/tb_sbcwin.sv
TB_PARAMS_small  := NUM_ANT=2 LOG2_NMAX=11
TB_PARAMS_large  := NUM_ANT=4 LOG2_NMAX=12

# Parts of a run start in parallel; the figures test is most of the small run
TB_PARTS_small          := figures
TB_PART_small_figures   := window_and_spread_figures
