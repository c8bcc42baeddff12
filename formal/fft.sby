# =============================================================================
# fft.sby : FFT descriptor path proof
# =============================================================================

[tasks]
order
cover

[options]
order: mode bmc
order: depth 68
cover: mode cover
cover: depth 68

[engines]
order: abc bmc3
cover: smtbmc yices

[script]
read_slang -I rtl/include -D VZ_FORMAL_FREE_RAM --top vz_fft_formal -G LOG2_NMAX=2 -G SPACING=4 vz_fifo.v vz_ram_dp.v fakeregfile_128x64.v vz_ram_sp_model.v vz_fft_stage_model.v vz_fft_twiddle_rom.v vz_fft_twiddle.v vz_fft_reorder.v vz_fft_bfp.v vz_fft.v vz_fft_formal.sv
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
