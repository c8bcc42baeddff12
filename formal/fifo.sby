# =============================================================================
# fifo.sby : show-ahead FIFO proofs
# =============================================================================

[tasks]
flops
flops6
ram

[options]
mode prove

[engines]
abc pdr

[script]
flops: read_slang --top vz_fifo_formal -G DEPTH=4 -G WIDTH=8 vz_fifo.v vz_ram_dp.v fakeregfile_128x64.v vz_fifo_formal.sv
flops6: read_slang --top vz_fifo_formal -G DEPTH=6 -G WIDTH=8 vz_fifo.v vz_ram_dp.v fakeregfile_128x64.v vz_fifo_formal.sv
ram: read_slang -D VZ_FORMAL_COLOUR -D VZ_FORMAL_LATENCY --top vz_fifo_formal -G DEPTH=4 -G WIDTH=1040 -G LATENCY=1 vz_fifo.v vz_ram_dp.v fakeregfile_128x64.v vz_fifo_formal.sv
prep -top vz_fifo_formal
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
rtl/common/vz_fifo.v
rtl/common/vz_ram_dp.v
rtl/macros/fakeregfile_128x64.v
formal/vz_fifo_formal.sv
