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
       the correlator specification (``make study-sbc``). The first position
       above the threshold, the rule before, gave 86.2 % on the target run
       but a lower mean over those realizations (74.4 % against 76.5 %).
   * - Worked case at 15 dB
     - At 30 dB, as in ``sbc/worked_case``, every estimate gives the ISI end
       of 128. At 15 dB the position before the step sometimes reaches the
       guard level, its sum with the confirmed position then stays below the
       threshold, and 7 of 81 model estimates give 136 (``make study-sbc``).
       The first position above the threshold gives 128 in all 81.
   * - Noiseless 1024-QAM runs not decoded exactly after lock
       (``top/qam1024_two_path_backoff``, ``top/drift_converged_from_lock``
       at N 256, ``top/throughput_decoder_stalls`` at N 4,096)
     - Frequency interpolation is cubic, and the float chain on the same
       windows is still not exact, for two causes outside the interpolation.
       In the first demodulated frame the common phase of the windows keeps
       turning from symbol to symbol, because the input stage is still
       removing part of the acquisition's CFO error. The common-phase tracker
       starts that frame from a zero rate, so the grid values of the other
       stagger phases lag behind the pilots of the symbol, and the next frame
       is exact. At N 4,096 the wrong decisions lie at subcarriers ±1, which
       the DC removal (``reg_dc_shift`` 14) turns against the neighbouring
       grid points. The table gives the wrong decisions of the float chain
       and of the design (``make test-top``).

       =============================  ======  ============  ============
       Test                           N       Small         Large
       =============================  ======  ============  ============
       qam1024_two_path_backoff       256     179 / 194     11 / 14
       qam1024_two_path_backoff       4,096                 3 / 4
       drift_converged_from_lock      256     55 / 53       57 / 56
       throughput_decoder_stalls      4,096                 283 / 460
       =============================  ======  ============  ============

       The qam1024 runs have 23,920 decisions at N 256 and 127,580 at
       N 4,096, the drift run 45,780 and the throughput run 191,360. The
       combined EVM against the float chain is -47.4 dB (small) and -52.3
       and -47.2 dB (large). With linear interpolation the drift run gave
       41 and 42 on the small build and the throughput run 216 and 308. The
       cubic weights can enlarge the lag of stale grid values next to fresh
       pilots by up to an eighth in an inner span, which may explain the
       rise, but that was not isolated. Each of these tests expects exact
       decisions on a noiseless channel and fails. The other noiseless runs
       on such a channel (``chain_one_antenna_noiseless``, 102 float errors
       of 48,816 on both builds, 440 with linear interpolation) are held to
       the float chain's count plus 0.5 %.
   * - Drift from lock at N 4,096 (``top/drift_converged_from_lock``)
     - In this test the lock frame's second data symbol is windowed for
       tracking, and the channel estimator seeds its slope rate from it (25,392 against about
       24,160 for 5 ppm, in units of 2^-32 turn per subcarrier). From the
       first demodulated symbol at N 4,096, K 2 and 5 ppm, 1,615 of 183,060
       decisions are wrong and 18 soft bits are zero on the large build
       (``make test-top``), against 5,855 for the float chain and 5,868 for
       the design without the seed. The errors fall from 192 and 1,106 in the
       first frame to 6 and 26 in the third. The chain model, run on the
       windows that test captured, gives 1,541 to 1,579 errors with the seed
       set to 23,000, 24,160 or 26,500, and 5,910 without the seed, so the
       remaining errors do not come from the slope rate. At the end of the
       frames the NCO increment is 2,378 (about 0.016 rad per symbol) on this
       channel without carrier offset. The common phase then moves by about
       0.013 rad per symbol, and the common-phase rate, which is not seeded,
       has reached only three quarters of that after eight symbols.

       A seed of the common-phase rate from the same tracking-only symbol,
       with the measured slope change removed to first order, was specified,
       modelled and built. With it the float chain and the design decoded
       ``qam1024_two_path_backoff`` at N 256 without error on both builds,
       and ``drift_converged_from_lock`` at N 4,096 gave 120 wrong decisions
       (float chain 106). It was not taken, because its products (20 by 19
       and 20 by 25 bits) and a 72-bit sum of three terms are not yet split
       into pipeline stages for the clock, and the control group of the
       top-level selection was not run on it.
   * - Delay spread below D_ref at high SNR (``top/delay_spread_high_snr``)
     - At 30 dB with equal paths at 0 and 87 (D_ref 88), 3 of 27 reports give
       80 on both builds. On the large build the located window starts show the
       schedule on the true prefix start from the first demodulated frame on
       (window offset 248, start 8 samples before the body), also at the three
       reports of 80, which are symbols 3 to 5 of frame 2 with the prefix end
       found on time. The schedule is therefore not late there, and the spread
       formula has nothing to add back. The 80 is the first confirmed position
       of the correlator, whose subblock holds seven samples of the echo, so
       the cause lies in the ISI-end estimate of the correlator and not in
       window control. The correlator model on the received samples of the
       large build, with the schedule on the true prefix starts and without the
       input stage, gives the same three estimates. Its squared coefficient at
       80, averaged over four symbols, is 0.779, 0.765 and 0.762 there and 0.51
       to 0.73 for every other symbol of frames 1 to 4, because the cross terms
       of the seven echo samples with the main path vary from symbol to symbol.
       The neighbour at 72 lies below the guard level, so the guarded sum takes
       position 80 twice and passes.
   * - Acquisition in the long selection (``make test-top-long``)
     - ``acquisition_from_search`` in its long form passes 18 of 24 cases on
       the small build and 23 of 30 on the large. Every case of N 256, L 64
       and N 512, L 128 fails on both builds. The test channel there has its
       last path at L - 1, on average 23 dB (L 64) or 46 dB (L 128) below
       the first, so the check accepts a window start of 0 or 1 sample
       before the body only. The correlator does not see that path and
       measures an ISI end of 12 to 28 at 15 and 30 dB, and window control
       places the window at the backoff point L - 8. The window starts lie
       5 to 13 samples before the body. At 5 dB they lie 4 to 24 samples
       before it (see the next item). A window of one or two samples cannot
       be met by placement from these estimates at any backoff, because
       the timing estimate is on a B/2 grid. The seventh failing case is
       N 1,024, L 256 at 5 dB on the large build, with window starts 128 to
       140 samples before the body against the last path at 127 (next
       item). The two cases of the small build at 5 dB that
       missed the float chain's count after tracking-only windows were
       issued (N 1,024, L 256 and N 2,048, L 512) pass with the seed bound
       of the channel estimator. The run took 47 minutes for both builds.
   * - No schedule move without an ISI-free region
     - A decision from an estimate without an ISI-free position moves the
       schedule by 0, and the lock step of such an estimate is taken from
       the timing maximum. When every estimate of a run is of that kind, as
       at 5 dB with the default threshold (the squared coefficient of an
       ISI-free subblock is about 0.58 against 0.75), the schedule keeps the
       error of the lock step for the whole lock period. In the long
       selection at 5 dB the window starts lie 76 to 86 (small build) and
       128 to 140 (large build) samples before the body at N 1,024, L 256,
       26 and 62 at N 2,048, L 512, and 216 at N 4,096, L 1,024. Only the
       large build's N 1,024 case leaves the ISI-free region of the test
       channel.
   * - First windows after lock past the prefix end on a very late first
       estimate
     - From lock to the first tracking decision the window is held up to
       B/2 deeper in the prefix (``doc/spec/win.rst``, First-Window Margin).
       A first prefix-end estimate later than backoff + B/2 (B at the default
       backoff) still puts these windows past the prefix end until tracking
       pulls the schedule back. The largest error measured at the default
       threshold is 12 samples with B 16 (N 1,024, L 256, 20 dB).
   * - Preamble issued late after a large early lock step
     - When the lock step (or its first part of at most STEP_MAX, 120) lands
       on a preamble and moves it more than about ISSUE_LEAD - 2B groups
       earlier, the preamble is issued at its application point, after its
       region start. The correlator still takes
       the region, but a change of N at that preamble would switch its tap
       lag late (assertion ``a_rgn_ahead_new_n``). A step above
       ISSUE_LEAD + L - backoff also loads the window after its start. With
       the acquisition bound N/32 + 8 plus the B/2 of the step, the first
       case is reachable from N 1,024 on and the second only with short
       prefixes at N 2,048 and 4,096. Neither was seen in a test.
   * - Output buffer proof bounded at beat level
     - Symbol admission, drop outcome, header order and that a refused symbol
       takes no buffer word are proved without a bound, but the claims that
       each symbol leaves complete with TLAST on its last beat are bounded
       (``make formal``). With formal symbol lengths of two to four beats the
       bound of 24 cycles covers two whole symbols of two beats, and on a
       three-word buffer the bound of 25 cycles covers a drop and two whole
       symbols. Neither reaches the port behaviour after a drop or a whole
       symbol of the product's lengths, and induction did not close without
       invariants on every buffer word.
   * - Acquisition bound measured in AWGN only
     - The timing error bound N/32 + 8 was measured without multipath, which
       delays the estimate by about half the delay spread. A noiseless
       N 4,096 run measured an error of 161, inside the N/16 widening of the
       first region but outside that bound.
   * - Hold margins below 10 ps
     - Seven units end between +6.2 ps (vz_sbc) and +9.3 ps of hold slack
       at the fast corner (``make pnr``), below the 10 ps margin that hold
       repair aims at. Every hold check passes.
   * - Hold uncertainty 20 ps
     - Hold uses a smaller uncertainty than setup because jitter does not act
       on a hold check. With 50 ps the hold repair of ``vz_report`` ran out of
       buffers.
   * - Layout of the large build not run
     - ``make pnr`` takes the small build unit by unit. The large build is
       synthesized and timed whole (``make synth``) but not laid out.
   * - Full large build 3 ps short of the clock in the synthesis estimate
     - ``make synth`` estimates the layout of the whole large build at
       -3 ps of setup slack, on the path from ``h3_p1`` to ``sum_p1`` in the
       correlator history (vz_sbc_hist). The same unit of the small build
       meets the clock after layout by +206.9 ps (``make pnr``). The path
       has not been split yet.
   * - Move field saturates at ±127 samples
     - A larger offset change happens only at a change of N, L or B, where
       the channel estimator restarts from the preamble. The lock step is
       taken in parts of at most 120, and a larger offset change of the
       symbol taking a part would still saturate. No such case was seen.
   * - Preamble after the first region windowed from the acquisition timing
     - When the first region is the last data symbol of the lock frame (every
       lock with K = 1), the next preamble is issued before the first
       estimate and is windowed from the acquisition timing with the
       first-window margin. Its window lies in the ISI region when that
       timing is early by more than the margin left to the ISI end, and past
       the prefix end when it is late by more than backoff + B/2, so the
       frame's channel estimate then starts from a preamble with ISI. The
       top-level tests that lock with K = 1 use flat channels
       (``frame_skip_every_n``). In the unit test ``lock_scan_crossing`` the
       window of that preamble starts 7 samples into a 12-sample ISI region.
   * - Frame counted as demodulated without its data symbols
     - A data symbol that takes the lock step or a part of it is windowed
       only when its move lies in [-(L - 1), 127]. Otherwise the rest of the
       frame is not windowed, but the frame was reported as demodulated at
       its preamble and is not counted in ``FRAME_SKIP``. The case needs a
       step or step part back of L or more, or a part of 120 with a large
       offset change, and it is tested only at unit level
       (``single_symbol_frames``).
   * - Channel estimate next to subcarrier 0 on dispersive channels
       (``chest/cubic_stencils_every_g`` on the large build)
     - Interpolation removes only the mean-delay slope. The stencils of the
       items within G of subcarrier 0 reach across the missing value at 0,
       and their error bound is about seven times that of an inner span. With
       the noiseless 3-sample echo of the test at D 24 the worst estimate
       there is -44.2 dB of \|H\| on the small build and -39.97 dB on the
       large (antenna 1 in a fade at k = 1), against the test's limit of
       -40 dB and -49.1 to -51.4 dB elsewhere (``make test-chest``). Four
       taps cannot do better there, because any 4-point rule exact for
       cubics over those grid points is this one.
   * - Cold-start convergence under clock drift
     - The channel estimator seeds the slope rate from a tracking-only symbol
       of the lock frame (``make test-chest``, ``drift_seed_from_lock``). When
       no such symbol reaches it, or its distance to the next preamble is 3
       or more than 4 symbols, the second-order trackers start from a zero
       rate and take about 13 symbols to settle, with band-edge EVM at
       N 4,096 near -20 dB meanwhile. Window control issues no tracking-only
       window past the first region when L is at most N/16 + 2B, and the
       first region's own window has usually passed at its issue, so such
       prefixes are seldom seeded. The common-phase rate is never seeded.
   * - Output buffer does not repair a symbol without EOS
     - A symbol whose end never arrives is flagged by an assertion only. The
       units in front of the buffer always close a symbol.
   * - Read flags of the RAM wrappers not reset
     - Where ``vz_ram_sp`` and ``vz_ram_dp`` map to macros, the flag of a
       read in the previous cycle (``read_q``) selects rd_data between the
       macro output and the held word, and it has no reset because the
       wrappers have no reset input. rd_data is therefore unknown from reset
       to the first read. The FFT delay lines, the FFT reorder block and
       ``vz_fifo`` use rd_data only under a reset flag of their own
       (``live_q``, ``og_req``, ``rd_pend``). The other users were not
       checked for it. A reset input would change every instance.
   * - DC shift held at zero for fewer than four cycles
     - The design clears every DC integrator in each cycle in which
       ``reg_dc_shift`` is 0, while the input model clears an antenna's
       integrator only when the shift is 0 in the cycle of that antenna's
       sample. The input specification does not say which applies to the
       other antennas, and the two disagree when the shift is 0 for one to
       three cycles. ``dc_shift_rewritten`` holds every value for 40 cycles
       or more and does not reach this case.
   * - Top-level selection runs under Verilator
     - The event simulator runs the top-level selection about five times
       slower than Verilator, past the time budget of a landing. Unit tests
       run on both.
   * - Gate-level one-frame run checks no unknowns past cycle 1,002
     - The one-frame test passes on the synthesized small build under
       Verilator (``make gate-top-frame``), which is two-state and reads the
       cells through their Liberty functions. On the event simulator with the
       platform's cell models, from unknown state, the test was run only to
       cycle 1,002 (``make gate-top-event``), with every control output
       known. The Verilator run took 33 minutes after flattening, above the
       30 minutes planned (``doc/gate_level.rst``).
