============
Known Issues
============

.. sectnum::

Open Items
==========

The table lists every failing test, missed target, unbuilt feature and known
weakness of the current design, one line and a reason each. Failing tests
stay in the suite and are listed in ``dv/known_failures.txt``, so they are
reported by ``make test`` without failing it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Delay-spread target missed (``sbc/target_figures``)
     - The estimate lies in [D_ref, D_ref + B] for 83.8 % of symbols against
       the 95 % target, with the ISI end at the first confirmed position
       (``make test-sbc``). The crossing of the averaged coefficient scatters
       from symbol to symbol by about one subblock on the exponential profile.
       Seven of the eight further realizations of
       ``target_figures_realizations`` (64 symbols each) are below 95 % too.
       Seeds 1 to 8 give 68.9, 98.4, 77.0, 91.8, 88.5, 75.4, 67.2 and 75.4 %.
   * - First-estimate placement at low prefix margin (``top/acquisition_from_search``)
     - At N 1,024 and 20 dB the single-symbol first estimate, on the half-subblock
       grid, can leave windows 4 samples inside the ISI when the backoff is only
       B/2. At N 256, L 8 and 5 dB the prefix correlation (about 0.58 squared)
       stays below the default threshold of 0.75, so the first region keeps
       reporting no ISI-free position and no frame is demodulated.
   * - Two frames skipped after lock at N 4,096 with K 2 (``top/evm_n4096``)
     - Acquisition reports the preamble when the plateau ends and the first
       estimate follows one region later, after window control has already
       scheduled the next frame. The test expects one skipped frame. The EVM
       of -49.2 dB meets the -42 dB target in the same run.
   * - Output buffer proof bounded at beat level
     - Symbol admission, drop outcome and header order are proved without a
       bound, but the claims that each symbol leaves complete with TLAST on its
       last beat are bounded at 26 to 32 cycles (``make formal``), which
       covers no whole symbol.
   * - Acquisition bound measured in AWGN only
     - The timing error bound N/32 + 8 was measured without multipath, which
       delays the estimate by about half the delay spread. A noiseless
       N 4,096 run measured an error of 161, inside the N/16 widening of the
       first region but outside that bound.
   * - Equivalence with X freedom in some units
     - Reads past the end of arrays in ``vz_chest`` part-selects and the
       ``vz_demap`` LLR table, and X constants in the references of several
       units, let the routed netlist take any value where the RTL gives X
       (``make pnr``).
   * - Thin hold margin in ``vz_sbc``
     - +0.5 ps at the fast corner into a history RAM macro data pin
       (``make pnr``), below the 10 ps margin that hold repair aims at.
   * - Hold uncertainty 20 ps
     - Hold uses a smaller uncertainty than setup because jitter does not act
       on a hold check. With 50 ps the hold repair of ``vz_report`` ran out of
       buffers.
   * - Layout of the large build not run
     - ``make pnr`` takes the small build unit by unit. The large build is
       synthesized and timed whole (``make synth``) but not laid out.
   * - Move field saturates at ±127 samples
     - A larger offset change happens only at lock (not demodulated) and at a
       change of N, L or B, where the channel estimator restarts from the
       preamble.
   * - Channel estimate next to subcarrier 0 on dispersive channels
     - Interpolation removes only the mean-delay slope. The items within G of
       subcarrier 0 are interpolated over 2G, so the curvature that a
       strongly dispersive channel keeps costs about four times the error of
       other spans there.
   * - Cold-start convergence under clock drift
     - From a cold start with drift, the second-order trackers take about 13
       symbols to settle. Until then band-edge EVM at N 4,096 is near -20 dB.
   * - Output buffer does not repair a symbol without EOS
     - A symbol whose end never arrives is flagged by an assertion only. The
       units in front of the buffer always close a symbol.
   * - Top-level selection runs under Verilator
     - The event simulator runs the top-level selection about five times
       slower than Verilator, past the time budget of a landing. Unit tests
       run on both.
