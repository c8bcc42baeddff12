# =============================================================================
# test.mk : output buffer tests
# =============================================================================

TB_TOP          := tb_obuf
TB_MODULE       := test_obuf
TB_DUT          := vz_obuf
TB_RUNS         := small large
TB_FILES        := rtl/macros/fakeram7_2048x39.v \
                   rtl/macros/fakeram7_256x32.v \
                   rtl/macros/fakeram7_64x256.v \
                   rtl/common/vz_fifo.v \
                   rtl/common/vz_ram_sp.v \
                   rtl/obuf/vz_obuf_beats.v \
                   rtl/obuf/vz_obuf.v \
                   dv/sva/vz_common_sva.sv \
                   dv/sva/vz_obuf_sva.sv \
                   dv/sva/vz_obuf_formal_sva.sv \
                   dv/unit/obuf/tb_obuf.sv
TB_PARAMS_small := LOG2_NMAX=11
TB_PARAMS_large := LOG2_NMAX=12
