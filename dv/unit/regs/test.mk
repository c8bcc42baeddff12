# =============================================================================
# test.mk : register block unit test settings
# =============================================================================

TB_TOP          = tb_regs
TB_MODULE       = test_regs
TB_DUT          = tb_regs
TB_FILES        = rtl/common/vz_reset_sync.v \
                  rtl/regs/vz_regs.v \
                  rtl/regs/vz_regs_cfg.v \
                  rtl/regs/vz_stats.v \
                  rtl/regs/vz_irq.v \
                  dv/sva/vz_regs_sva.sv \
                  dv/unit/regs/tb_regs.sv
TB_RUNS         = small large
TB_PARAMS_small = NUM_ANT=2 LOG2_NMAX=11
TB_PARAMS_large = NUM_ANT=4 LOG2_NMAX=12
