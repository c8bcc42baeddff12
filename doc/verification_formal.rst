Formal Proofs
=============

Scope
-----

SymbiYosys proves properties of four units: the output buffer at
``LOG2_NMAX = 8``, the show-ahead FIFO at four and six entries (flip-flop
form) and at four entries of 1,040 bits (register-file form), the report
joiner at ``LOG2_NMAX = 8`` and the descriptor path of the FFT at
``LOG2_NMAX = 8`` with two antennas. ``make formal`` runs every proof and
fails on any result other than PASS, and ``make formal-faults`` shows that
proofs fail on copies of the RTL with one fault. The harnesses, the exact
property lists, the run times and the fault table are described in
``formal/README.rst``.

Every harness watches one item (a symbol, a report half or a window) chosen
by a free input, so every admission index is covered, and colours the items
before, at and after it in two bits that the unit carries without reading
(sequence number or frame number). Inputs follow the rules of the
specification. RAM contents are free wherever a property does not depend on
them.

Results
-------

The table gives each proof, its size and depth, and what it shows. Depths are
in clock cycles from the reset.

================  ================  ===========  ============================================
Proof             Size              Depth        Shows
================  ================  ===========  ============================================
obuf_port         LOG2_NMAX 8       unbounded    AXI4-Stream hold and stability, reset and
                                                 quiet behaviour, TUSER padding and mode
                                                 flag, ``ob_sym_out`` timing, one
                                                 ``ob_drop`` per symbol at most
obuf_hdr          LOG2_NMAX 8       unbounded    one outcome per symbol (header or drop)
                                                 before the next SOS, the header carries the
                                                 symbol's seq, tag and drop flag, no header
                                                 overflow, one header pop per packet, no
                                                 buffer word for a refused symbol
obuf_symbols      LOG2_NMAX 8       26           symbol and tag order, tags stepping by at
                                                 most one without a drop, first flag, TLAST at
                                                 the exact count, beat order within a symbol,
                                                 beats show their packet's header
obuf_whole        LOG2_NMAX 8,      24           the order and beat claims of obuf_symbols
                  2 to 4 beats                   over two whole symbols (cover at cycle 21)
obuf_drop         LOG2_NMAX 8,      25           the same claims over a drop and two whole
                  3 words,                       symbols (covers at cycles 21 and 23)
                  2 to 4 beats
obuf_srst         LOG2_NMAX 8       unbounded    with the soft reset request free: AXI4-Stream
                                                 hold, quiet only on request and left when it
                                                 falls, no symbol beat started on request, the
                                                 close-out beat form
obuf_srst_beats   LOG2_NMAX 8,      24           the beat claims with the request free, no
                  3 words,                       beat of a symbol after its close-out beat,
                  2 to 4 beats                   no later symbol before an earlier one is
                                                 complete, dropped or cut, no stored beat
                                                 without its header (covers of a symbol held
                                                 across a withdrawn request delivered whole
                                                 at cycle 13, behind a cut packet at cycle
                                                 21)
report_order      LOG2_NMAX 8       unbounded    reports leave in the order of their window
                                                 halves, each once, three beats with TLAST
                                                 on the third, a lost report signalled, no
                                                 report lost across a withdrawn request but
                                                 the one cut, quiet and no-start rules as
                                                 for the buffer
report_fields     LOG2_NMAX 8       unbounded    as report_order, and each report carries its
                                                 own seq, tag, flags and demodulated flag,
                                                 and the latest SNR given for its seq
fft_order         LOG2_NMAX 8       unbounded    window descriptors reach the output in
                                                 order, each once, after the window, with its
                                                 seq, tag and abort OR, and the descriptor
                                                 FIFO never overflows or underflows
fifo, fifo6       4 and 6 entries   unbounded    count, full and empty, no entry lost, copied
                                                 or reordered
fifo_ram          4 x 1,040         unbounded    as fifo, with ``empty`` allowed to lag
                                                 ``count`` by one cycle
================  ================  ===========  ============================================

The output buffer proves symbol order and the absence of lost or copied
symbols without bound at the level of the header FIFO, for any buffer
contents. The beat-level claims (one TLAST per symbol at its exact count,
each beat showing its packet's header) are bounded. At the product's symbol
lengths the bound covers only the first beats of the first symbol, so
``obuf_whole`` replaces the length table by one of two to four beats and
keeps the rest of the buffer as built. Its bound of 24 cycles covers two whole
symbols of two beats but not a drop, which needs six symbols waiting.
``obuf_drop`` also shrinks the buffer to three words through the parameter
``BUF_WORDS``, which gives a header FIFO of two entries by the product's
formula, and its bound of 25 cycles covers a drop and two whole symbols but
not the port after the drop. No beat-level claim is proved without a bound. The header-order proof carries
invariants on the admission stage. Without them PDR did not close once the
admission and output registers were written without an x default.

The report joiner is proved without bound by k-induction with invariants on
the FIFO contents. The FFT descriptor path is proved without bound by
k-induction at 256 points, with the butterfly stages replaced by a control
delay and windows allowed back to back. A cover at four points shows two
whole symbols leaving the same harness.

The same properties run as concurrent assertions in every unit test of the
buffer, the report assembler and the FFT, on the event simulator and on
Verilator, where they compare every symbol, report and descriptor with a
copy kept by the checker.
FFT sizes of 256 points and up, a change of N between windows and a time
bound from a complete symbol to its TLAST are not covered formally.
