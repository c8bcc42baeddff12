# =============================================================================
# test.mk : report assembler tests
# =============================================================================

TB_TOP          := vz_report
TB_MODULE       := test_report
TB_DUT          := vz_report
TB_RUNS         := small large
TB_FILES        := rtl/common/vz_fifo.v \
                   rtl/report/vz_report.v \
                   dv/sva/vz_common_sva.sv \
                   dv/sva/vz_report_sva.sv
TB_PARAMS_small := LOG2_NMAX=11
TB_PARAMS_large := LOG2_NMAX=12
