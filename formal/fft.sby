# =============================================================================
# fft.sby : FFT descriptor path proofs
# =============================================================================

[tasks]
order
cover
order_bmc

[options]
order: mode prove
order: depth 56
cover: mode cover
cover: depth 68
order_bmc: mode bmc
order_bmc: depth 68

[engines]
order: smtbmc yices
cover: smtbmc yices
order_bmc: abc bmc3

[script]
order: read_slang -I rtl/include -D VZ_FORMAL_FREE_RAM --top vz_fft_formal -G LOG2_NMAX=8 -G SPACING=256 vz_fifo.v vz_ram_dp.v fakeregfile_128x64.v vz_ram_sp_model.v vz_fft_stage_model.v vz_fft_twiddle_rom.v vz_fft_twiddle.v vz_fft_reorder.v vz_fft_bfp.v vz_fft.v vz_fft_formal.sv
cover: read_slang -I rtl/include -D VZ_FORMAL_FREE_RAM --top vz_fft_formal -G LOG2_NMAX=2 -G SPACING=4 vz_fifo.v vz_ram_dp.v fakeregfile_128x64.v vz_ram_sp_model.v vz_fft_stage_model.v vz_fft_twiddle_rom.v vz_fft_twiddle.v vz_fft_reorder.v vz_fft_bfp.v vz_fft.v vz_fft_formal.sv
order_bmc: read_slang -I rtl/include -D VZ_FORMAL_FREE_RAM --top vz_fft_formal -G LOG2_NMAX=2 -G SPACING=4 vz_fifo.v vz_ram_dp.v fakeregfile_128x64.v vz_ram_sp_model.v vz_fft_stage_model.v vz_fft_twiddle_rom.v vz_fft_twiddle.v vz_fft_reorder.v vz_fft_bfp.v vz_fft.v vz_fft_formal.sv
prep -top vz_fft_formal
flatten
memory_map
splitcells
simplemap
setundef -undriven -anyseq
setundef -anyseq
opt -full
setattr -unset keep
setattr -mod -unset keep
opt_clean -purge

[files]
rtl/include/vz_ports.vh rtl/include/vz_ports.vh
rtl/include/vz_defs.vh rtl/include/vz_defs.vh
rtl/include/vz_desc.vh rtl/include/vz_desc.vh
rtl/common/vz_fifo.v
rtl/common/vz_ram_dp.v
rtl/macros/fakeregfile_128x64.v
formal/vz_ram_sp_model.v
formal/vz_fft_stage_model.v
rtl/fft/vz_fft_twiddle_rom.v
rtl/fft/vz_fft_twiddle.v
rtl/fft/vz_fft_reorder.v
rtl/fft/vz_fft_bfp.v
rtl/fft/vz_fft.v
formal/vz_fft_formal.sv
