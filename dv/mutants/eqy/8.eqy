# =============================================================================
# 8.eqy : fill_q reset value in window estimate evaluation
# =============================================================================
# Gold is the design, gate the mutant copy that run.py prepares under
# build/mutants/8. fill_q is read only in ST_E5 and ST_E6, and ST_E4 writes it
# on every path into them, so the reset value never reaches a port. The proof
# leaves fill_q unmatched and gives its readers the state register.

[gold]
read_verilog -Irtl/include rtl/win/vz_win_est.v dv/mutants/eqy/vz_ram_ports.v
prep -top vz_win_est
flatten
memory_map
opt_clean

[gate]
read_verilog -Irtl/include build/mutants/8/rtl/win/vz_win_est.v dv/mutants/eqy/vz_ram_ports.v
prep -top vz_win_est
flatten
memory_map
opt_clean

[match *]
gold-nomatch fill_q
gate-nomatch fill_q

[partition *]
amend state_q

# The sat strategy is left out: it passed a partition whose reset value
# differs between gold and gate, which the abc pdr run of sby refutes.
[strategy pdr]
use sby
depth 5
engine abc pdr
