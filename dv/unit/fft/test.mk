# =============================================================================
# test.mk : FFT unit test settings
# =============================================================================

# The long sweeps run outside CI:
#   make test-fft TB_RUNS="small_long large_long"
TB_TOP                 := tb_fft
TB_MODULE              := test_fft
TB_DUT                 := vz_fft
TB_RUNS                ?= small large
TB_FILES               := rtl/common/vz_fifo.v \
                          rtl/common/vz_ram_sp.v \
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
                          rtl/fft/vz_fft_reorder.v \
                          rtl/fft/vz_fft_bfp.v \
                          rtl/fft/vz_fft.v \
                          dv/sva/vz_common_sva.sv \
                          dv/sva/vz_fft_sva.sv \
                          dv/unit/fft/tb_fft.sv
TB_PARAMS_small        := NUM_ANT=2 LOG2_NMAX=11 LONG=0
TB_PARAMS_large        := NUM_ANT=4 LOG2_NMAX=12 LONG=0
TB_PARAMS_small_long   := NUM_ANT=2 LOG2_NMAX=11 LONG=1
TB_PARAMS_large_long   := NUM_ANT=4 LOG2_NMAX=12 LONG=1

# Parts of the large run start in parallel; the two size tests are the longest
TB_PARTS_large          := tones sequence
TB_PART_large_tones     := sizes_random_and_tones
TB_PART_large_sequence  := size_sequence_short_prefix
