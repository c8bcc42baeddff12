# =============================================================================
# 18.eqy : in_valid_a reset value in the output buffer
# =============================================================================
# Gold is the design, gate the mutant copy that run.py prepares under
# build/mutants/18, at LOG2_NMAX = 8. in_valid_a is read only through take,
# which also needs in_sos_a or keep. Both are zero until the first clock after
# reset, which loads in_valid_a from the input in both designs.

[gold]
read_verilog -Irtl/include rtl/obuf/vz_obuf.v rtl/obuf/vz_obuf_beats.v rtl/common/vz_fifo.v dv/mutants/eqy/vz_ram_ports.v
chparam -set LOG2_NMAX 8 vz_obuf
prep -top vz_obuf
flatten
memory_map
opt_clean

[gate]
read_verilog -Irtl/include build/mutants/18/rtl/obuf/vz_obuf.v rtl/obuf/vz_obuf_beats.v rtl/common/vz_fifo.v dv/mutants/eqy/vz_ram_ports.v
chparam -set LOG2_NMAX 8 vz_obuf
prep -top vz_obuf
flatten
memory_map
opt_clean

[match *]
gold-nomatch in_valid_a
gate-nomatch in_valid_a

[partition *]
amend keep
amend in_sos_a

# The sat strategy is left out: it passed a partition whose reset value
# differs between gold and gate, which the abc pdr run of sby refutes.
[strategy pdr]
use sby
depth 5
engine abc pdr
