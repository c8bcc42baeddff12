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
       The comparison of ISI-end rules on 100 model realizations is given in
       the correlator specification (``make study-sbc``).
   * - Worked case at 15 dB
     - At 30 dB, as in ``sbc/worked_case``, every estimate gives the ISI end
       of 128. At 15 dB the position before the step sometimes reaches the
       guard level, its sum with the confirmed position then stays below the
       threshold, and 7 of 81 model estimates give 136 (``make study-sbc``).
       The first position above the threshold gives 128 in all 81.
   * - First-estimate placement at low prefix margin (``top/acquisition_from_search``)
     - At N 1,024 and 20 dB the single-symbol first estimate, on the half-subblock
       grid, can leave windows 4 samples inside the ISI when the backoff is only
       B/2. At N 256, L 8 and 5 dB the prefix correlation (about 0.58 squared)
       stays below the default threshold of 0.75, five frames are skipped and
       only frame 1 is windowed, so no demodulated symbol carries FLAG_NOISI.
   * - Frames skipped after lock at small K (``top/frame_skip_every_n``,
       ``top/evm_n4096``)
     - The first estimate after lock arrives after window control has
       scheduled the next frame. At every N two frames are skipped with K 2
       and three with K 1, and the largest-N throughput, drift and 1024-QAM
       runs (K 2 or 3) are skipped one frame too many, so their windows carry
       the wrong frame labels. The EVM of ``evm_n4096`` (-49.2 dB) meets the
       -42 dB target in the same run.
   * - Reported delay spread below zero (``top/enabled_antennas``,
       ``top/soft_reset_mid_packet``, ``top/hard_reset_mid_traffic``,
       ``top/drift_schedule_moves`` and others)
     - The spread is formed as isi - end + L, which is negative when the
       above-threshold run is longer than L (a subblock straddling the prefix
       end still passes). Reports of -4 to -168 samples were seen, most in
       the silence after the frames. At 30 dB on a channel with D_ref 88
       (``top/delay_spread_high_snr``) a positive prefix-end error gives 80,
       below D_ref.
   * - Frequency interpolation across the window's phase ramp
       (``top/evm_n256``, ``top/qam1024_two_path_backoff``,
       ``top/chain_one_antenna_noiseless``, ``top/reconfiguration_run``,
       ``model/test_chain_evm_against_float[256]``)
     - The channel estimator interpolates on values that still carry the
       linear phase of the window position, which scales the mid-span estimate
       by cos(π·m·G/N) for a window m samples ahead of the first path. The
       float chain removes the timing slope, so against it EVM at N 256 is
       -13.3 dB (small) and -16.2 dB (large), about 10,000 of 23,920
       1024-QAM decisions are wrong at backoff 2B, and the noiseless 40-frame
       reconfiguration run has 2,526 of 290,856 wrong decisions.
   * - Decisions under 5 ppm sampling offset from lock
       (``top/drift_converged_from_lock``)
     - On a noiseless channel with 1024-QAM at N 256 about 3,540 of 45,780
       decisions are wrong from the first demodulated symbol on. The float
       chain on the same windows misses about 200 of them, although it is
       exact on windows cut from the channel output without the front end.
   * - First windows after lock past the prefix end on a very late first
       estimate
     - From lock to the first tracking decision the window is held up to
       B/2 deeper in the prefix (``doc/spec/win.rst``, First-Window Margin).
       A first prefix-end estimate later than backoff + B/2 (B at the default
       backoff) still puts these windows past the prefix end until tracking
       pulls the schedule back. The largest error measured at the default
       threshold is 12 samples with B 16 (N 1,024, L 256, 20 dB).
   * - Two frames skipped after lock with K = 1
     - The first region is the only data symbol of the lock frame, and its
       estimate arrives about 2B + N/16 groups after the next preamble's
       prefix start, after that preamble has been issued. The next frame is
       therefore not demodulated either. Demodulating it would need its
       preamble windowed from the acquisition timing alone.
   * - Preamble issued late after a large early lock step
     - When the lock step lands on a preamble and moves it more than about
       ISSUE_LEAD - 2B groups earlier, the preamble is issued at its
       application point, after its region start. The correlator still takes
       the region, but a change of N at that preamble would switch its tap
       lag late (assertion ``a_rgn_ahead_new_n``). A step above
       ISSUE_LEAD + L - backoff also loads the window after its start. With
       the acquisition bound N/32 + 8 plus the B/2 of the step, the first
       case is reachable from N 1,024 on and the second only with short
       prefixes at N 2,048 and 4,096. Neither was seen in a test.
   * - Output buffer proof bounded at beat level
     - Symbol admission, drop outcome and header order are proved without a
       bound, but the claims that each symbol leaves complete with TLAST on its
       last beat are bounded (``make formal``). With formal symbol lengths of
       two to four beats the bound of 24 cycles covers two whole symbols of
       two beats. It reaches no drop and no whole symbol of the product's
       lengths, and induction did not close without invariants on all 364
       buffer words.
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
     - The channel estimator seeds the slope rate from a tracking-only symbol
       of the lock frame (``make test-chest``, ``drift_seed_from_lock``). When
       no such symbol reaches it, or its distance to the next preamble is 3
       or more than 4 symbols, the second-order trackers start from a zero
       rate and take about 13 symbols to settle, with band-edge EVM at
       N 4,096 near -20 dB meanwhile. The common-phase rate is never seeded.
   * - Output buffer does not repair a symbol without EOS
     - A symbol whose end never arrives is flagged by an assertion only. The
       units in front of the buffer always close a symbol.
   * - Top-level selection runs under Verilator
     - The event simulator runs the top-level selection about five times
       slower than Verilator, past the time budget of a landing. Unit tests
       run on both.
   * - One-frame test not passed on the synthesized small build
     - On the event simulator the netlist's rp_tvalid and sb_tvalid become
       unknown from cycle 680 of ``gate_one_frame``, after configuration and
       enable, and stay unknown (``make gate-top-event``). The simulator ran
       1.6 cycles a second, and the Verilator build of the netlist did not
       finish in 18 minutes, so the test has not run to its end on the
       netlist (``doc/gate_level.rst``). Reset from X passes.
   * - Cover points not hit
     - The cover points listed in ``doc/coverage.rst`` (section Results) were
       measured by ``make coverage`` and not hit by any unit or top-level
       test. The causes have not been analysed.
