Formal Proofs
=============

Scope
-----

SymbiYosys proves properties of the output buffer at ``LOG2_NMAX = 8`` and
of the show-ahead FIFO at four and six entries (flip-flop form) and at four
entries of 1,040 bits (register-file form). ``make formal`` runs every proof
and fails on any result other than PASS, and ``make formal-faults`` shows that
each proof fails on a copy of the RTL with one fault. The harnesses, the
exact property lists and the fault table are described in ``formal/README.rst``.

The buffer harness picks one symbol and one of its beats by free inputs, so
every admission index and beat position is covered, and marks them in the
sequence number and TDATA bit 0. Inputs follow the rules of the specification
(framing, one beat per four cycles, exact beat counts, legal codes). The RAM
wrapper is replaced by its contract, or by a RAM that returns arbitrary words
where a property must hold for any buffer contents.

Results
-------

The table gives each proof, its mode and what it shows.

============  ===================  ==============================================
Proof         Mode                 Shows
============  ===================  ==============================================
obuf_port     unbounded            AXI4-Stream hold and stability, reset and
                                   quiet behaviour, TUSER padding and mode flag,
                                   ``ob_sym_out`` timing, one ``ob_drop`` per
                                   symbol at most
obuf_hdr      unbounded            one outcome per symbol (header or drop)
                                   before the next SOS, the header carries the
                                   symbol's seq, tag and drop flag, no header
                                   overflow, one header pop per packet
tag_order     bounded, 32 cycles   symbols and tags leave in admission order,
                                   tags step by at most one without a drop
obuf_symbols  bounded, 26 cycles   all of the above plus first flag, TLAST at
                                   the exact count, beat order within a
                                   symbol, beats show their packet's header
fifo          unbounded            count, full and empty, no entry lost, copied
fifo6                              or reordered
fifo_ram      unbounded            as fifo, with ``empty`` allowed to lag
                                   ``count`` by one cycle
============  ===================  ==============================================

Symbol order and the absence of lost or copied symbols are proved without
bound at the level of the header FIFO, for any buffer contents. The step from
headers to beats (one TLAST per symbol at its exact count, each beat showing
its packet's header) is proved only to the bounded depths, which cover the
first beats after a reset and neither a whole symbol (at least 689 cycles)
nor a drop. Induction on it did not close without invariants on the buffer's
internal pointers, queue and drop state. The same properties are asserted in
every simulation of the buffer by ``vz_obuf_formal_sva``, which compares each
delivered symbol and beat with its own copy of the admitted ones. The soft
reset close-out, the subcarrier and CSI fields and a time bound from a
complete symbol to its TLAST are not covered formally.
