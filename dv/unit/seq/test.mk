# =============================================================================
# test.mk : sequencer tests
# =============================================================================

TB_TOP           := tb_winseq
TB_MODULE        := test_seq
TB_DUT           := tb_winseq
TB_RUNS          := small large
TB_FILES         := rtl/common/vz_fifo.v \
                    rtl/common/vz_ram_dp.v \
                    rtl/regs/vz_regs.v \
                    rtl/regs/vz_regs_cfg.v \
                    rtl/seq/vz_seq.v \
                    rtl/win/vz_win_dec.v \
                    rtl/win/vz_win_place.v \
                    rtl/win/vz_win_sched.v \
                    rtl/win/vz_win_est.v \
                    rtl/win/vz_win_fwd.v \
                    rtl/win/vz_win.v \
                    dv/sva/vz_seq_sva.sv \
                    dv/sva/vz_win_sva.sv \
                    dv/unit/win/tb_winseq.sv
TB_PARAMS_small  := NUM_ANT=2 LOG2_NMAX=11
TB_PARAMS_large  := NUM_ANT=4 LOG2_NMAX=12
