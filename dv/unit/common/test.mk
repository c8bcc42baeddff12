# =============================================================================
# test.mk : wrapper tests
# =============================================================================

TB_TOP           := tb_common
TB_MODULE        := test_common
TB_DUT           := tb_common
TB_RUNS          := deep shallow tiled tiled_rows fifo_ram
TB_FILES         := rtl/common/vz_fifo.v \
                    rtl/macros/fakeram7_2048x39.v \
                    rtl/macros/fakeram7_256x32.v \
                    rtl/macros/fakeram7_64x256.v \
                    rtl/macros/fakeregfile_128x64.v \
                    rtl/common/vz_ram_sp.v \
                    rtl/common/vz_ram_dp.v \
                    rtl/common/vz_reset_sync.v \
                    dv/sva/vz_common_sva.sv \
                    dv/unit/common/tb_common.sv
TB_PARAMS_deep   := FIFO_DEPTH=8 RAM_DEPTH=64
TB_PARAMS_shallow := FIFO_DEPTH=3 RAM_DEPTH=16
TB_PARAMS_tiled  := FIFO_DEPTH=8 RAM_DEPTH=1024
TB_PARAMS_tiled_rows := FIFO_DEPTH=5 RAM_DEPTH=4096
TB_PARAMS_fifo_ram := FIFO_DEPTH=33 RAM_DEPTH=64 WIDTH=157
