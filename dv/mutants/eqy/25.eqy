# =============================================================================
# 25.eqy : rd_first reset value in the FFT reorder read side
# =============================================================================
# Gold is the design, gate the mutant copy that run.py prepares under
# build/mutants/25, in the small build (NUM_ANT = 2, LOG2_NMAX = 11). rd_first
# reaches the RAM address through first_r1, first_r2 and addr_r3, and a read
# that uses it needs rd_act, which only a start sets, and a start loads
# rd_first. The RAM model compares the address only while the RAM is enabled.

[gold]
read_verilog -Irtl/include rtl/fft/vz_fft_reorder.v rtl/common/vz_fifo.v dv/mutants/eqy/vz_ram_ports.v
chparam -set NUM_ANT 2 -set LOG2_NMAX 11 -set DATA_W 18 vz_fft_reorder
prep -top vz_fft_reorder
flatten
memory_map
opt_clean

[gate]
read_verilog -Irtl/include build/mutants/25/rtl/fft/vz_fft_reorder.v rtl/common/vz_fifo.v dv/mutants/eqy/vz_ram_ports.v
chparam -set NUM_ANT 2 -set LOG2_NMAX 11 -set DATA_W 18 vz_fft_reorder
prep -top vz_fft_reorder
flatten
memory_map
opt_clean

[match *]
gold-nomatch rd_first,first_r1,first_r2,addr_r3,u_ram.addr
gate-nomatch rd_first,first_r1,first_r2,addr_r3,u_ram.addr

[partition *]
amend req_now,rd_act,req_r1,req_r2,req_r3,wr_pend,u_ram.en,u_ram.wr_en

# The sat strategy is left out: it passed a partition whose reset value
# differs between gold and gate, which the abc pdr run of sby refutes.
[strategy pdr]
use sby
depth 5
engine abc pdr
