====================
Design Review Record
====================

.. sectnum::

Findings on the Architecture
============================

The architecture was reviewed against the requirements before design work.
Each finding was worked as a concrete case through the plan, and the plan was
changed before any RTL was written. The table gives the failing case, its
severity, the fix, and the unit tests (unit and test name) that cover it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - L changes 256 to 64 to 256 at N 1,024, B 16, M 4. Positions outside
       the short region keep stale sums and history, the moving average
       subtracts unrelated entries, energies go negative, and windows use
       prefix ends measured under the old L.
     - critical
     - History and sums are cleared at every change of N, L, B or M.
       Estimates are offsets from the schedule, windows are placed from the
       schedule, and schedule moves are frozen until the average holds only
       symbols of the new configuration.
     - sbc ``l_change_m16``, win ``prefix_down_up_long_average``, top ``reconfiguration_run``
   * - DR2
     - Large build, N 4,096 to 256 at L 8. Reorder reads started late and ran
       at the write rate, so short symbols queued, the descriptor FIFO
       overflowed and the reorder RAM was overrun.
     - critical
     - Reorder reads start a fixed 2^LOG2_NMAX pushes after each symbol's
       first write, the RAM is addressed by push count, and the latency is
       constant. Descriptor FIFO depth from the in-flight formula with an
       overflow assertion.
     - fft ``size_sequence_short_prefix``
   * - DR3
     - A commit for frame F lands after the correlator took the previous
       pending configuration, so descriptors and correlator disagree.
     - high
     - One application point per frame in time-base units ahead of the
       preamble's correlator region. Configuration and tag are issued there
       to every unit, and later commits apply at the next frame as late.
     - seq ``commit_race``, top ``commit_race``
   * - DR4
     - N 1,024 to 512. Acquisition's running sums subtract terms never added,
       R settles at twice its value and every preamble check misses.
     - high
     - Sums are cleared on entering search and at an N change, then add
       without subtracting for N/2 groups.
     - acq ``n_change_confirmed``
   * - DR5
     - Soft reset while the decoder stalls mid-symbol. TVALID falls before its
       handshake, the next symbol joins the cut one, and the pending
       configuration is lost.
     - high
     - Each stream completes its beat and closes the packet with TLAST and an
       abort flag before reset. A status bit shows completion. Configuration
       is held in the register block.
     - obuf and report ``soft_reset_close_out``, regs ``test_soft_reset``, seq ``soft_reset_pending``, top ``soft_reset_mid_packet``
   * - DR6
     - N 1,024, B 16 at 15 dB. The last above-threshold position flips by 8,
       the window jumps with no record, and stored channel estimates carry a
       wrong phase ramp.
     - high
     - Windows are placed from the schedule. Estimates move the schedule by
       at most one sample per symbol (one step at lock), every move is carried
       in the descriptor and applied by the channel estimator.
     - win ``drift_slips``, chest ``window_moves``, top ``drift_schedule_moves``
   * - DR7
     - Large build with two antennas wired. Groups wait for all four
       antennas, FIFOs overflow and lock never holds.
     - high
     - Antenna-enable register taken at search, groups released on enabled
       antennas, disabled slots carry zeros and are excluded.
     - input ``disabled_antennas``, chest and mrc ``disabled_antennas``, top ``enabled_antennas``
   * - DR8
     - N 1,024, D 12. Noise variance of a symbol is complete only at its last
       pilot, a block-exponent change shifts every LLR by 6 dB, and residuals
       against a noisy stored estimate read high.
     - medium-high
     - The combiner uses the previous symbol's smoothed variance, rescaled by
       the block-exponent change, and the residual is corrected for the
       stored estimate's noise.
     - chest ``block_exponent_changes`` and ``snr_accuracy``, demap ``exponent_change_keeps_llr_scale``
   * - DR9
     - N 4,096, L 64 at 15 dB. The plateau's end crossing is about 146
       samples late, outside the correlator's capture range.
     - high
     - Preamble timed from the midpoint of the above-threshold interval. The
       first region after lock is widened by the stated bound and moves the
       schedule in one step. Demodulation starts at the next preamble.
     - acq ``search_sweep``, win ``track_basic`` (one-step move at lock), top ``acquisition_from_search``
   * - DR10
     - 15-path exponential channel with delays under 128. Paths beyond about
       48 samples carry under 1% of the power, so threshold detection cannot
       meet a target stated against the largest delay.
     - medium
     - The reference delay spread of a test channel is defined as the delay
       beyond which the residual power falls below a stated level, fixed
       before measurement. The estimate is also printed against the largest
       path delay.
     - sbc ``target_figures`` (delay-spread figure below target, listed as a known issue), sbcwin ``window_and_spread_figures``

Second Review Cases
===================

A second reading of the plan against the requirements found the cases below.
Each held for the plan and was settled in the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR1
     - A commit changes N for frame 100 and lock is lost in frame 98. Search
       has no schedule, so no application point comes and acquisition keeps
       the old lag forever.
     - high
     - The frame count runs from the time base in search. A pending
       configuration is applied when due, and at once before the first lock,
       when its target has passed, or when it is committed as immediate. The
       search then restarts.
     - seq ``stranded_pending`` and ``search_commit_rules``
   * - SR2
     - True CFO of +0.8 subcarrier. After a reacquisition the preamble is
       measured behind the NCO, the increment is rebuilt from that residual
       alone and the loop settles exactly one subcarrier off.
     - high
     - At each acquisition the new coarse value is the measured CFO plus the
       increment in use during the measurement, and the loop integrator is
       cleared.
     - input ``reacquisition_cfo``, top ``signal_loss_reacquisition``
   * - SR3
     - N 4,096, L 1,024 with 5 ppm clock drift. A slope measured on symbol s
       and applied from s+1 always trails by one symbol of drift, 0.08 rad at
       the band edge, which breaks 1024-QAM.
     - medium-high
     - Phase and slope trackers are second order. The change per symbol is
       estimated and the predicted change is added to the next symbol's
       alignment. The first slope rate is measured between a tracking-only
       symbol of the lock frame and the next preamble.
     - chest ``clock_drift_second_order``, ``drift_seed_from_lock``
   * - SR4
     - N 1,024, delay spread 128, backoff 32, L shortened from 256 to 144.
       The window lands 16 samples inside the ISI, and the ISI rule and the
       prefix-end rule move the schedule in opposite directions.
     - high
     - Only the prefix end moves the schedule. The window starts at the later
       of prefix end minus backoff and ISI end, capped at the prefix end. The
       ISI end is kept through prefix-only changes.
     - win ``review_a_short_prefix``
   * - SR5
     - A strobe stops inside a window. Lock is lost, but the FFT stays held
       with complete symbols trapped behind the unfinished window.
     - high
     - On loss of lock, window control completes the open window with zero
       groups, one per frame, and flags the symbol as aborted.
     - win ``review_b_abort``, fft ``abort_mid_window``

Findings from the Top-Level Tests
=================================

The correlator's target run and the top-level tests found the cases below
after the units had passed their own tests. TR2, TR4 to TR6, TR8 to TR11,
TR14 to TR18, TR20 and TR21 were fixed in the specification and the RTL. TR1
and TR7 were changed in both, and their targets are still missed. TR3 is
open, although its test passes. TR12 was fixed by the relative threshold
(next section), and TR13 and TR19 are open with failing cases.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TR1
     - N 1,024, L 256, B 16, M 4, T² 58,982, 15 dB, exponential test channel
       with D_ref 28. The first position above the threshold on the averaged
       coefficient wanders by two or three positions where the coefficient
       crosses slowly, so 86.2 % of estimates lie in [D_ref, D_ref + B]
       against the 95 % target, and noise alone can pass a position early,
       which reports a delay spread shorter than the channel's.
     - medium
     - The ISI end is the first position above the threshold whose guarded
       three-position sum passes too. The rule was chosen on 100 channel
       realizations other than the target run's (``make study-sbc``), where
       it raises the mean in-range share from 74.4 % to 76.5 % and halves the
       estimates below D_ref. The target run gives 83.8 %, so the target is
       still missed (known issue).
     - sbc ``target_figures``, ``target_figures_realizations``, ``worked_case``
   * - TR2
     - A run of above-threshold positions longer than L (a subblock that
       straddles the prefix end still passes at the default threshold) gives
       d = isi - end + L below zero. Reports carry spreads of -8 in
       ``reconfiguration_run`` and -32 in ``hard_reset_mid_traffic``, and the
       MAC shortens the prefix from that number.
     - high
     - The delay spread is the ISI end measured from the schedule, moved by
       the prefix-end error only when the schedule is late, and limited to
       0 to L. Window placement stores the same value.
     - win ``track_basic``, ``drift_quantized`` and ``review_a_short_prefix`` (reports against the model), every top-level test checks each report's spread
   * - TR3
     - N 1,024, L 256, 20 dB, backoff B/2. The first estimate comes from one
       symbol on the B/2 grid, and its crossing at the prefix end lands up to
       12 samples late, so the first demodulated windows start up to 4
       samples past the prefix end.
     - high
     - Open. Two fixes were measured and not taken. Stepping the schedule
       half a grid step early leaves it there inside the grid's dead band,
       and giving the step symbol's window B/2 more backoff until the
       schedule can move places the first frame's windows 16 samples from
       the body. Both make ``hard_decisions_all_modulations`` decide 12 to
       13 of 30,520 bits wrongly at 1024-QAM, a test that passes with the
       window 8 samples from the body. The test case passes since the first
       region is the first data symbol (TR5), whose crossing lands 4 samples
       late, but the margin is not held by design.
     - top ``acquisition_from_search``
   * - TR4
     - N 256, L 8, 5 dB. No position reaches the default threshold, the first
       estimate never steps, and no frame is demodulated.
     - high
     - Without an ISI-free position the best subblock (``sbc_est_max``)
       stands in for the run. The first estimate steps from it, windows start
       at its centre or later, and the symbols are demodulated with
       ``FLAG_NOISI`` in descriptor and report. The lock is kept.
     - win ``first_noisi_step`` and ``noisi_tracking``, top ``acquisition_from_search``
   * - TR5
     - N 4,096, L 512, K 2. The first region was the second data symbol of
       the lock frame, so the first estimate arrived after the next frame's
       preamble had been scheduled without demodulation, and two frames were
       skipped.
     - medium
     - A first region may be strobed after its start while its start plus N
       has not reached the correlator taps, so it is the first data symbol of
       the lock frame. The step may land on a preamble, and each frame is
       decided at its preamble's issue. With K = 1 two frames were still
       skipped (TR8).
     - win ``track_basic`` and ``lock_scan_crossing``, top ``evm_n4096``
   * - TR6
     - N 256, L 8, flat channel. With the spread measured from the schedule
       the window offset slews by one sample as the crossing moves on the
       grid, and a backward schedule move in the same symbol brought two
       window starts 262 pushes apart, below the FFT's minimum of 263
       (``throughput_decoder_stalls``, assertion ``a_window_spacing``).
     - high
     - The offset does not move back in a symbol whose schedule moves back,
       so window starts within a frame stay at least N + L - 1 groups apart.
     - top ``throughput_decoder_stalls``
   * - TR7
     - N 256, D 24, backoff 2B, 1024-QAM, noiseless two-path channel
       (``qam1024_two_path_backoff``). Linear interpolation over spans of G,
       and of 2G across subcarrier 0, left an estimate error of -27 dB of the
       peak response next to subcarrier 0 and -39 dB elsewhere
       (``make study-chest``), and the decisions were not exact.
     - medium
     - Cubic Lagrange interpolation from the two nearest grid points on
       either side in the frame of the timing slope, with one-sided stencils
       at the band edges and stencils that leave out subcarrier 0. The test
       still fails, mainly because the common-phase tracker starts the first
       demodulated frame from a zero rate (known issue).
     - chest ``cubic_stencils_every_g`` and ``pure_delay_interpolation``,
       top ``qam1024_two_path_backoff``
   * - TR8
     - N 4,096, L 512, K 2, noiseless (``evm_n4096``, and
       ``drift_converged_from_lock`` at 5 ppm). The acquisition timing was
       more than 127 samples early, and the lock step landed on the preamble
       after a tracking-only window. Its move field saturated at 127, so the
       channel estimator seeded the slope rate from a wrong move and the
       combined EVM against the float chain was +4.9 dB.
     - high
     - A step beyond 120 samples either way is taken in parts of at most 120
       on consecutive symbols, so every move field is exact.
     - win ``large_lock_step``, top ``evm_n4096`` and ``drift_converged_from_lock``
   * - TR9
     - K = 1. The first estimate arrives after the next preamble is issued,
       so that frame was skipped too and two frames were skipped after every
       lock (``frame_skip_every_n``).
     - medium
     - The preamble issued right after the first region is windowed from the
       acquisition timing and its data symbol takes the step. A data symbol
       is windowed only after the step and with a move in [-(L - 1), 127],
       otherwise the rest of its frame is not windowed.
     - win ``single_symbol_frames`` and ``lock_scan_crossing``, top ``frame_skip_every_n``
   * - TR10
     - N 256, L 32, K 4, tracking-only windows on every data symbol of the
       lock frame whose window is still ahead. A lock step back of more than
       L - 1 on the symbol after such a window brings the two window starts
       closer than N + L - 1 groups, and one of more than L makes them
       overlap. Found by reasoning on the acquisition bound.
     - medium
     - Past the first region a tracking-only window is issued only when
       L > N/16 + 2B, which covers a step back within the first region's
       widening plus 2B. The bound
       checker asserts that windows never overlap and start at least 263
       groups apart (``a_win_apart``).
     - win ``lock_frame_training``
   * - TR11
     - N 256 to 1,024, L 8, B 8, flat channel, backoff 8, 15 and 30 dB
       (``acquisition_from_search`` in the long selection). The backoff
       point is the prefix start and the measured ISI end is 0, so the
       window was placed at the prefix start with no margin. A schedule one
       or two samples early put window starts 9 or 10 samples before the
       body, inside the previous symbol.
     - medium
     - The window keeps B/2 from a measured ISI end, or the middle of an
       ISI-free run shorter than B (guard point of the window placement),
       which puts it at 4 in this case.
     - win ``backoff_full_prefix``, top ``acquisition_from_search`` (N 512,
       L 8, 15 dB, and the long selection)
   * - TR12
     - N 1,024, L 256, B 16, equal paths at 0 and 87, 30 dB
       (``delay_spread_high_snr``). Three of 27 reports give a spread of 80
       against D_ref 88 with the schedule on the true prefix start. The
       averaged coefficient of the subblock at 80, which holds seven echo
       samples, passes the threshold for three symbols, and its neighbour
       below the guard level lets the guarded sum confirm it.
     - low
     - The correlator tests each position relative to the preamble's
       plateau coefficient at T² 0.94 by default, which fails the subblock
       with seven echo samples, and the ISI end is interpolated at the
       subblock centre. The reports give 96 to 102 against D_ref 88.
     - top ``delay_spread_high_snr``, ``delay_spread_shares``
   * - TR13
     - N 256, L 64 and N 512, L 128 with the test channel's last path at
       L - 1, 5 to 30 dB (``acquisition_from_search``, long selection). The
       check allows a window start of 0 or 1 sample before the body, and
       the window is placed at the backoff point, 5 to 13 samples before it
       at 15 and 30 dB.
     - low
     - None. The last path lies 23 or 46 dB below the first and is not
       measurable, and no placement from estimates on the B/2 grid meets a
       two-sample window.
     - top ``acquisition_from_search`` (long, known issue)
   * - TR14
     - N 1,024, L 256 and N 2,048, L 512 at 5 dB on channels without drift
       (``acquisition_from_search``, long selection). The slope-rate seed
       from the single tracking-only symbol of the lock frame was -679,016
       and 188,648, and the runs missed 8,690 and 7,575 of 54,912 decisions
       against limits of 8,441 and 7,539 (float chain plus 0.5 %).
     - medium
     - A seed outside [-2^16, 2^16) is dropped, which limits seeding to
       sampling-clock offsets up to 12 ppm. Both cases pass with 8,262 and
       7,383 wrong decisions against float-chain counts of 8,422 and 7,502,
       and the small build passes 15 of 24 cases (``make test-top-long``).
     - chest ``seed_bound``, top ``acquisition_from_search`` (long selection)
   * - TR15
     - N 4,096, K 2, 5 ppm, noiseless 1024-QAM (``drift_converged_from_lock``).
       The common-phase tracker started the first demodulated frame from a
       zero rate while the input stage still removed part of the
       acquisition's CFO error, so 1,615 of 183,060 decisions were wrong.
     - high
     - The common-phase rate is seeded from the lock frame's tracking-only
       window with the slope change removed to first order, and the pilot
       correlation values are rounded, which removed a bias of 1.4 % in the
       slope seed. Frame 1 is within the float chain's count plus 0.5 %, and
       frames 2 and 3 still miss (known issue).
     - chest ``common_phase_seed_from_lock``, ``common_phase_seed_not_taken``,
       top ``drift_converged_from_lock``, ``qam1024_two_path_backoff``
   * - TR16
     - N 4,096, noiseless 1024-QAM. The DC removal at shift 14 turned
       subcarriers ±1 by 2.3°, a bend the pilots at spacing 6 to 24 cannot
       follow, and decisions there were wrong.
     - medium
     - The shift is k + log2 N - 8 with a 37-bit integrator, so the corner is
       0.0025 of a spacing at every N. A shift of zero clears every
       antenna's integrator in each cycle in which it is zero.
     - input ``dc_shift_scaled_with_n``, ``dc_shift_zero_short``, top
       ``qam1024_two_path_backoff``
   * - TR17
     - N 256, Ta 0.5, plateau 16, silence with a single sample of 1. The
       threshold product rounded down to 0, so the lone sample formed a run of
       N groups and was reported as a preamble.
     - low
     - The threshold product is rounded up, so a group of small R needs a
       nonzero P.
     - acq ``lone_sample_in_silence``
   * - TR18
     - Full large build. The synthesis estimate missed the clock by 3 ps on
       the running-sum add of the correlator history, and then by 19 ps on
       the restart select in front of the acquisition's 46-bit running sums
       and by 11 ps on their carry chain.
     - medium
     - The history and bank adds are split over two stages and the tap lag
       is registered. The acquisition's running sums select the restart
       after their adders and carry from their low to their high half
       through a register, and the metric takes back that cycle by
       normalizing in one stage, so every latency is kept. The estimate is
       +61 ps.
     - ``make synth``, sbc ``taps_and_lag``, acq unit tests
   * - TR19
     - N 4,096, 5 ppm (``drift_converged_from_lock``). The acquisition's coarse
       CFO, summed over the whole run, is off by 0.0041 subcarrier, and the
       loop removes it at 2^-4 per estimate. A first loop estimate taken at
       full gain was built and made the run worse (615, 839 and 383 wrong in
       frames 1 to 3), because the step took force after the windows that
       seed the estimator's common-phase rate.
     - medium
     - Not taken. The estimator would have to follow the increment change in
       its rate, or the acquisition would have to sum P over the plateau only
       (known issue).
     - top ``drift_converged_from_lock`` (known issue)
   * - TR20
     - K 1, lock at N 4,096 on the large build, N 256 committed for the next
       frame (``first_region_then_short_n``). The first region still
       correlated when the next region switched the lag, and its read at lag
       N 4,096 came after the write of the same word, so it returned the
       group itself, the coefficient was 1 and the prefix end 116 samples
       late. Lock was lost.
     - high
     - The delay line reads the lag before the write of each group, and the
       lag register holds LOG2_NMAX + 1 bits.
     - top ``first_region_then_short_n``
   * - TR21
     - N 256, L 8, 5 dB, relative mode (``acquisition_from_search``, small
       build). In the single-symbol first region a data subblock 20 samples
       after the ISI-free one passed by chance and set the prefix end, so the
       lock step was 28 samples late and 20 windows lay past the body.
     - high
     - In the relative mode the prefix end is the last position above the
       threshold within L - B/2 of the first confirmed position. The CFO sum
       still runs over the whole above-threshold run. The confirmation result
       reaches the evaluator by the cycle of position k + 2, which an
       assertion checks.
     - top ``acquisition_from_search``, sbc ``relative_run_end_at_l_equal_b``,
       model ``test_run_end_limited_in_mode_1``

Review of the Relative Threshold
================================

The correlator's threshold test was changed so that the residual ISI that a
position may hold does not depend on the SNR. The change was reviewed before
its RTL, by a reviewer given the requirements, the specifications and the
change. The first version took the reference from the maximum of the previous
region. RT1 to RT4 broke it, and the reference was moved to the preamble's
plateau coefficient measured by acquisition, which ISI does not lower. The
table gives the findings on the first version and what the final design does
with each.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RT1
     - N 1,024, L 64, B 16, M 4, 30 dB, paths at 0 (0 dB) and 96 (-6 dB).
       Every position holds ISI and reaches about 0.64. A reference taken
       from the correlation maximum is lowered by the same ISI, so the
       relative test passed positions with ISI and the spread was reported
       as 0 or 8 without ``FLAG_NOISI``, where the absolute test flagged 94 %
       of symbols.
     - critical
     - The reference is the squared coefficient of the preamble's half-symbol
       correlation at its plateau, which depends on the SNR only, because both
       halves see the same channel.
     - sbc ``relative_isi_over_prefix``, model ``test_isi_over_whole_prefix_is_noisi``
   * - RT2
     - N 1,024, L 256, B 16, 5 dB. The first region after lock had no
       reference and took the absolute test. Noise lifted scattered
       positions, the lock step error had a median of -84 samples, and 34 of
       100 seeds put windows outside the ISI-free region.
     - high
     - The preamble found in search supplies the reference before lock, so
       the first region is tested relative to it.
     - sbc ``relative_first_region``, top ``acquisition_isi_free_5db``
   * - RT3
     - Loss of signal with lock held, M 1, B 8, one antenna. A noise maximum
       used as reference had a median of 0.47, above the floor of 1/4, and
       noise regions were reported with random spreads and no flag.
     - medium
     - The reference of the last preamble stays in force, so noise regions
       fail the relative test and are flagged. The floor applies to the
       preamble coefficient.
     - sbc ``relative_signal_loss_and_lock_loss``, model ``test_reference_held_until_reset``
   * - RT4
     - 5 dB, flat channel, T² 0.90. The maximum of many noisy positions
       biased the reference upwards and only 14 % (M 1) to 31 % (M 4) of
       ISI-free positions passed.
     - medium
     - The preamble coefficient averages N/2 groups per value, so the bias of
       its maximum is small. The default T² was chosen on the study set.
     - model ``test_relative_finds_plateau_at_5db``, ``make study-sbc`` at 5 dB
   * - RT5
     - The specification did not say in which mode the targets are measured.
     - medium
     - Every target is measured at the default programming, relative mode
       with the chosen T².
     - sbc ``target_figures``, sbcwin ``window_and_spread_figures``
   * - RT6
     - Nr = Dr = den' = 2^15, num' = 2^13, T² 0x4000. The exact test is an
       equality and passes, but an exponent window of -1 to 1 as in the
       maximum comparison fails it.
     - low
     - The specification requires the comparison to be exact at every
       exponent difference.
     - sbc ``relative_exponent_extremes``, model ``test_relative_against_fractions``

Review of the Schedule Changes
==============================

Window control was changed so that no symbol is lost, mislabelled or placed
outside its region after lock: demodulation starts only at a preamble that
completes the lock step, the preamble and its window always issue ahead of
their regions, the move field carries every move exactly, and tracking-only
windows are issued in any frame that is not demodulated. The change was
reviewed before its RTL by a reviewer given the requirements, the
specifications and the change. The table gives the findings and the fixes,
which were made in the specification and the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - WS1
     - N 1,024, L 256 to 16 for the frame after lock, B 16, K 2, backoff 8,
       acquisition error +48. A tracking-only window at offset 240 is
       followed by the preamble that takes the step of -48 and jumps to
       offset 0, so the two windows overlap by 32 groups.
     - high
     - Every window starts at least N + 7 groups after the previous window
       of the lock. A symbol whose offset jumps or that takes a step part is
       raised to the least offset that meets this, and is not windowed when
       that offset lies past its prefix.
     - top ``tracking_window_spacing_new_l``, assertion ``a_win_apart``
   * - WS2
     - K 1, lock at N 4,096, N 256 and L 8 committed for the next frame. The
       preamble's region would start its correlation before the first
       region's had ended, so it was dropped without estimate and the report
       stream stopped while lock was kept.
     - high
     - A region never starts its correlation before the previous one has
       ended. The symbol right after a first region that would break this is
       skipped, and its frame is reported as not demodulated.
     - top ``first_region_then_short_n``, assertion ``a_rgn_tap_order``
   * - WS3
     - N 4,096, L 1,024, B 16, acquisition error +136. The step was split
       into -120 and -16 over symbols that were not windowed, so the channel
       estimator seeded a later preamble from a record three symbols old,
       without the move of -120.
     - medium
     - STEP_MAX is 256, above the acquisition bound plus the first region's
       widening, so no step inside the bound is split. A seed record is used
       only by the preamble whose sequence number is the record's plus its
       distance, and a gap in the sequence numbers after the record voids it.
     - top ``split_step_seed_n4096``, ``seed_gap_split_step``, assertions
       ``a_seed_seq``, ``a_seed_no_gap``
   * - WS4
     - N 256, L 8, B 8, flat channel, T² 0.90. A first-window limit of L - B
       puts the window at offset 0, one or two samples into the previous
       symbol when the step leaves the schedule early.
     - medium
     - The limit until the first decision is the later of L - B and the
       guard point, which gives offset 4 here.
     - top ``acquisition_from_search`` (N 512, L 8), win ``first_window_margin``
   * - WS5
     - The skip count after a lock with a split step, and a loss of lock in
       the middle of a step, were not specified.
     - low
     - The sequencer specification counts the frames up to the first whose
       preamble is windowed with the step complete. A loss of lock drops the
       remaining step, the held report and the wait for the application
       point.
     - top ``frame_skip_every_n``, ``k1_dispersive_every_n``

Review of the Coarse CFO
========================

The coarse CFO of acquisition was the angle of P summed over the whole
above-threshold run. On the flanks of the plateau one half window holds data,
and the cross terms of data and preamble biased the angle by 0.0012 to 0.0052
subcarrier at N 4,096 on noiseless channels. The change takes the angle of P
at the run's reference group, the group of the largest coefficient, which
lies on the plateau. It was reviewed before its RTL by a reviewer given the
requirements and the specification before and after the change. The table
gives the findings and what the final design does with each.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RA1
     - N 256, L 64, one stream, 5 dB, 6,000 preambles. One group has 1.7
       times the error variance of the run sum (the run also averages the
       flanks), and 23 to 36 errors exceed 0.05 subcarrier against 0 or 1.
     - medium
     - The group's P is taken only when its coefficient a/b is at least 3/4
       (about 9 dB), and the run sum below. The level was chosen on
       held-out streams.
     - ``make study-acq``, acq ``search_sweep``, ``coarse_cfo_noiseless``
   * - RA2
     - N 256, L = B = 8, one stream, 5 dB: 12 to 18 of 3,000 errors above
       0.05 subcarrier with the run sum, before the change.
     - medium
     - The 0.05 bound is stated for two or more streams, and the one-stream
       shortfall is listed as a known issue.
     - listed
   * - RA3
     - The noiseless bound of 0.0005 subcarrier named no input level, clipping
       or DC. At rms 6 to 30 and with a DC offset of 0.1 of the rms the error
       reaches 0.0024 to 0.0057.
     - low
     - The bound names its conditions: input near 3,000 rms, no clipped
       sample, no DC left at the taps. The figures outside them are stated.
     - acq ``coarse_cfo_noiseless``
   * - RA4
     - Specification text kept the removed CFO sum, the table measured with
       it, and an unqualified claim that the reference group lies on the
       plateau.
     - low
     - Text corrected, tables measured again (``make test-acq``), and the
       tie of reduced pairs near a delay spread of L stated.
     - ``make test-acq``
   * - RA5
     - ACQ_THRESH was documented as Ta² (0.25), while the unit and the models
       use it as Ta, so the reset threshold is Ta = 0.25 and every bound was
       measured at Ta = 0.5.
     - low
     - The interface now documents Ta. The reset value is unchanged, and the
       difference is listed as a known issue.
     - listed

Review of the Rate Seeds
========================

The channel estimator took a rate seed only below 12 ppm, while window control
follows sampling-clock offsets of up to 400 ppm, so at 400 ppm the first
demodulated frame converged from zero rates. The seed is now taken over the
supported range (400 ppm, at most half a sample per symbol) by a gate that
follows the measured quality of the seed. Three gates were designed. The first,
on the coherence of the seed's pair sum, was reviewed before its RTL and broken
by RS1. The second, on the spread of two half seeds, was built and missed its
target run. It dropped the noiseless 400 ppm seed of ``drift_schedule_moves``,
whose halves the drift's own interference keeps apart, and let some noisy 5 dB
seeds through. The third, on the significance and precision of the seed against
the preamble's S/N, was reviewed before its RTL (RG1 to RG6). Without drift
it never took the slope seed, and the common-phase seed, which was taken only
with it, was lost with it, so two top-level tests that had passed lost
decisions to the acquisition's CFO residual. The fourth design, the final one,
gives the common-phase seed a gate of its own on the angle β of U and the
count m of grid points of Z0. It was reviewed before its RTL (RP1 to RP4). The
table gives the findings on the first, third and fourth designs and what the
final design does with each.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RS1
     - Exponential channel, N 256 and 4,096, D 6 and 24, one and four antennas.
       The pair coherence falls with fading alone (noiseless median γ² 0.38
       at N 256, D 24), so no constant keeps noiseless seeds and drops 5 dB
       ones.
     - high
     - The gate predicts the seed's noise from the preamble's S/N and the
       pair count, and takes a seed that is significant against it or
       precise in absolute terms.
     - ``make study-seed``, chest ``seed_gate``
   * - RS2
     - d 4 at half a sample per symbol (N 4,096, L 1,024, 98 ppm): the
       first-order slope removal of the common-phase seed changes sign near
       a band-edge turn of 4.3 rad, and ρP is off by π/4 per symbol.
     - critical
     - ρP takes its seed only when the band-edge turn is at most
       x_max = 0.4 rad (\|e\| ≤ E(N)) and otherwise follows the rate rule.
     - ``make study-seed``, chest ``common_phase_seed_not_taken``,
       ``seed_range_400ppm``
   * - RS3
     - N 256, 400 ppm, d 4 (turn 1.2 rad) on tilted, two-path and
       exponential channels: the ρP seed is worse than none (0.023 to 0.032
       rad per symbol against a true 0.013).
     - high
     - The same limit x_max, within which the study saw at most 0.0030 rad
       per symbol.
     - ``make study-seed``, chest ``seed_range_400ppm``
   * - RS4
     - An L change between the record and its preamble: the seed measures
       the drift over N + L of the old prefix (21 % off at N 4,096).
     - medium
     - The record holds L, and both seeds are dropped when it differs.
     - chest ``seed_l_change``
   * - RS5
     - The plausibility bound of 2^22 can never fire at N 4,096 with d 2 or 4.
     - low
     - Bound min(2^22, 2^(32 - log2 N)), one sample per symbol.
     - chest ``seed_gate``, assertion ``a_seed_bound``
   * - RS6
     - c needs 25 bits at \|e\| < 2^24.
     - low
     - With the limit x_max, c and U are sized for the values a taken seed
       can have (22 and 57 bits).
     - assertions ``a_phase_seed_slope``, ``a_phase_seed_vector``
   * - RS7
     - The aligned record saturates after a block-exponent shift of +2 and
       clips its phase (ρR 16 to 19 % off in 2 of 30 trials).
     - low
     - The seed alignment never scales up (db clamped to -15 to 0), because
       only angles are taken from the seed.
     - chest ``drift_seed_variants``
   * - RS8
     - The sequence-gap rule also drops a seed when the symbol without a
       window had no move.
     - low
     - Accepted, and the specification says that any symbol without a window
       voids the record.
     - chest ``seed_sequence_gap``, top ``seed_gap_split_step``
   * - RG1
     - The drift's interference sets the measured S/N, so the significance of
       a drifting seed does not grow with the drift. N 256, D 24, one
       antenna, noiseless, 200 to 400 ppm: every seed dropped although its
       error is a median 17 % of the rate.
     - high
     - A precision rule takes seeds with a small predicted error whatever
       their size. Weak cells (N 256 from 10 to 20 dB, N 1,024 with D 24 or
       one antenna) still lose most seeds and converge from zero rates,
       which is listed.
     - ``make study-seed``, listed
   * - RG2
     - The study's stimulus put no drift interference on the preamble's odd
       subcarriers, so every noiseless seed read an infinite S/N.
     - high
     - The study puts (πkε)²/4 on the odd and (πkε)²/12 on the even
       subcarriers of the preamble.
     - ``make study-seed``
   * - RG3
     - (S + N)/N never falls below 0 dB, so pure-noise seeds were taken at -3
       and -10 dB with four antennas.
     - high
     - s is S/N, L2(ΣA - ΣE) - L2(ΣE), a seed with ΣA ≤ ΣE is dropped, and an
       SNR floor of 1.5 dB applies.
     - chest ``seed_gate``, ``make study-seed``
   * - RG4
     - The criterion needs a significance of about 4 to 5 standard deviations,
       not 3.
     - medium
     - The calibration gives 4.0. One cell of the check set has 2 % of its
       seeds taken and bad against the 1 % allowed, which is listed.
     - ``make study-seed``, listed
   * - RG5
     - The variance model ranks channels wrongly (flat channels are more
       precise than predicted).
     - medium
     - Channel kinds are cells of their own in the calibration.
     - ``make study-seed``
   * - RG6
     - Widths and the case ΣE = 0 were not stated.
     - low
     - Every term is 18 bits signed at most, and ΣE = 0 gives s = 32,767.
     - assertions ``a_gate_log_range``, ``a_gate_sums``
   * - RR1
     - A false lock on the decaying DC residual after reset (N 256, DC of 3 to
       5 % of full scale) let the rates learned on noise survive into the
       real lock, whose first frame missed 4,022 to 9,997 of 24,416 decisions
       against about 500 for the float chain. Found by a top-level test, not
       by a review.
     - high
     - The rates restart at the next preamble after a break in the sequence
       numbers or a symbol with ``FLAG_LOCK_FIRST``, unless it takes a seed.
     - chest ``rate_restart_after_gap``, top ``dc_offset_per_antenna``,
       assertion ``a_rate_restart``
   * - RP1
     - The precision limit of the common-phase gate was derived from Q_ABS,
       whose variance model overstates the slope's. At zero rate (N 4,096,
       D 24, one antenna, 20 dB) 5.8 to 9 % of the seeds were taken and bad.
     - high
     - Q_ABS_P is calibrated on held-out seeds with common-phase steps up to
       0.2 rad per symbol: 15,965 (a predicted error of 0.0045 rad per
       symbol).
     - ``make study-seed``, chest ``common_phase_seed_not_taken``
   * - RP2
     - The derived significance threshold (4.0·σP) leaves about 2 % of seeds
       bad where the true angle is near 2·σP (N 1,024, D 24, one antenna,
       flat, 10 dB: 2.4 %).
     - high
     - Q_SIG_P is calibrated: 49,397 (\|β\| ≥ 6.8·σP).
     - ``make study-seed``
   * - RP3
     - The slope removal carries the noise of e into β through the channel's
       power centroid, which σP leaves out (rms up to 1.8·σP on one-antenna
       exponential channels at N 256).
     - medium
     - Covered by the calibration, with channel kinds as cells of their own.
       The model term was not added, because it needs the magnitudes of Z0
       and Z1 and more logarithm steps than the finisher has left at N 256.
       Three cells of the check set have 2 of 100 seeds bad, which is listed.
     - ``make study-seed``, listed
   * - RP4
     - The range test \|e\| ≤ E(N) uses the measured e, so when ρR is not
       seeded the removal can act beyond x_max.
     - medium
     - The calibration sets hold such seeds (up to 400 ppm at every SNR) and
       count them against P_BAD. A margin of 3·σe on the slope's variance
       model would drop the seed of the N 512, L 8 acquisition case.
     - ``make study-seed``


Review of the DFT-Domain Interpolation
======================================

The DFT-domain interpolation of release 1.1 was reviewed before design work
against the requirements and the channel estimator's specification. Each
finding was worked as a concrete case, and the architecture was changed before
the specification was written. The sections named in the table are those of
DFT-Domain Interpolation in the receiver specification. The covering tests are
listed in its section Tests of Release 1.1 and are written together with the
RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR11
     - N 1,024, D 12, backoff 32, paths at 0 and 10, delay spread 16. The
       window 32 samples before the prefix end delays both paths by 32, while
       the kept taps were placed from the delay spread alone, so neither path
       was kept and every DFT item carried an estimate near zero. With the
       test channel, paths beyond 73 samples were cut.
     - high
     - The kept taps run from x - Δ - pre to x - Δ + d + post in the
       slope-removed frame, with x = L - w the distance from the window start
       to the scheduled prefix end and Δ the delay of the set's slope (Tap
       Window).
     - chest ``dft_window_backoff``
   * - DR12
     - One path, pure delay, backoff 32, N 1,024, G 4. The captured grid
       turns by π/4 per grid point, so the straight-line fill across the guard
       band is wrong by twice \|H\|² in mean square, its error lands inside
       the window, and about 60 subcarriers at each band edge are 6 dB off.
     - high
     - Every grid value is turned back by g·R_ref before the fill and the
       transforms, and every DFT value is turned forward by k·Rpred on the
       read path (Slope Removal and Fill, Read Path).
     - chest ``dft_pure_delay_fill``
   * - DR13
     - The common phase restarts at every preamble, so a set used across a
       preamble is off by the phase of a whole frame, about 0.40 rad at K 30
       and 0.79 rad at K 60 with 0.013 rad per symbol. A preamble set had no
       predicted phase at all.
     - high
     - A preamble set takes R0, phase zero and its own exponent. A per-lock
       offset Φ, advanced at every preamble by the phase predicted for it,
       puts every set and symbol on one phase scale (Capture, Lock Phase
       Scale).
     - chest ``dft_read_alignment``, top ``dft_phase_across_preamble``
   * - DR14
     - N 1,024, G 4. Each forward pass took a block exponent of its own while
       the set had one reference, so items with k ≡ 0 mod 4 could be 6 dB off
       from those with k ≡ 2, and 16-QAM outer points were decided as inner
       ones.
     - high
     - All forward passes use one fixed scaling schedule chosen by M, and the
       set's exponent is that of the inverse transform plus the schedule's
       (Forward Passes).
     - chest ``dft_residue_scale`` and ``dft_set_every_size``
   * - DR15
     - Large build, N 1,024, D 6, L 64, K 1. A set takes about 3.3 symbol
       periods, the next preamble came after 2 and abandoned it, so no set was
       ever published and nothing was counted.
     - high
     - A busy engine skips the preamble snapshot and finishes the set in
       flight. Sets are abandoned only on an N or D change, a change to
       cubic, a break of the sequence or a reset, and skipped and abandoned
       snapshots are counted (Snapshots, Reconfiguration, Errors and Reset,
       Memories and Cycle Budget).
     - chest ``dft_snapshot_schedule``, top ``dft_short_frames``
   * - DR16
     - DFT, then cubic for 1,000 frames, then DFT again. Data symbols 1 to 3
       of the first DFT frame used a set 1,000 frames old, possibly one
       finished after the change to cubic.
     - low
     - Every cubic symbol voids both halves and abandons the set in the
       engine (Reconfiguration, Errors and Reset).
     - chest ``dft_void_rules``, top ``dft_mode_changes``


Review of the DFT-Domain Interpolation Specification
====================================================

The rows below came from a review of the release 1.1 specification of the
DFT-domain interpolation, against the architecture, the transform engine's
specification and the released units. DR17 to DR23 record where the
specification departs from the architecture or adds to it, DR17 and DR23 as
notes on the cycle budget and the precision. DR24 to DR27 are faults found in
the specification afterwards, and their fixes were made in the
specification. DR28 was found by the bit-exact model of the estimate sets and
is not fixed yet. The covering tests are listed in the specification's section
Tests of Release 1.1. None of them is in the suite yet, because the
estimator's schedule, read path and wiring of release 1.1 are not built.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR17
     - Large build, N 1,024, D 12 (G 4), L 256, K 1. A preamble's set takes
       up to 11,128 cycles and the next preamble comes 8·1,279 = 10,232
       cycles later, so it finds the engine busy. The architecture named
       only L below 3N/16 in the large build at K 1, which is the D 24
       figure. D 6 is busy at every L with K 1, and so is the small build at
       D 6 and K 1 up to L 112 at N 1,024.
     - low
     - No design change, because the skip rule handles every case. The
       budget gives the busy cases per build, G and K (Memories and Cycle
       Budget), with the limits for a new L or B of DR25.
     - top ``dft_short_frames`` (not yet run)
   * - DR18
     - N 1,024, D 12 (M 256), x 32, paths at 0 and 10. The kept taps start
       below delay 0, so the delays -11 to -1 sit at indices 245 to 255.
       Turning a tap by its index instead of its delay adds exp(-j2πr/G) to
       every wrapped tap, 90° at r 1, and the error of the set against the
       float chain rises from -57.3 dB to +1.8 dB.
     - high
     - Each kept tap has a signed delay n from a to e, is stored at index
       n mod M and is turned by n (Tap Window, Forward Passes).
     - chest ``dft_window_backoff`` and ``dft_set_every_size`` (not yet run)
   * - DR19
     - Lock lost and regained. The first region of the new lock is not
       windowed when its window has passed at its issue, so the new lock
       reaches the estimator without FLAG_LOCK_FIRST, and "sets taken since
       the last lock" had no signal to act on. Symbols of the new lock read a
       set of the old one, turned by the old lock's Φ.
     - high
     - Every symbol that breaks the sequence (a gap in the sequence numbers
       or FLAG_LOCK_FIRST) voids both halves, abandons the set in the engine
       and clears Φ. Every new lock starts with such a symbol
       (Reconfiguration, Errors and Reset).
     - chest ``dft_void_rules``, top ``dft_lock_loss`` (not yet run)
   * - DR20
     - Every set. The architecture gave the DC grid point its cubic value,
       but subcarrier 0 is a guard with h = 0 in the cubic path, and the
       weight ROM has no f = 0 row, so the inverse transform had no defined
       input at DC.
     - medium
     - DC takes the stencil-5 Lagrange value at k = 0 in the slope-removed
       frame, with weights -10,923, 43,691, 43,691 and -10,923. They sum to
       65,536, so a flat grid is kept (Slope Removal and Fill).
     - chest ``dft_pure_delay_fill`` and ``dft_set_every_size`` (not yet run)
   * - DR21
     - N 1,024, D 12, L 256, backoff 32 (w 224). Read as window control's
       offset w, the window offset placed the kept taps at 181 to 221 with
       Δ 35, pre 8, d 16 and post 16, while the paths lie at -3 and 7, which
       repeats DR11.
     - high
     - The descriptor carries w and the stored spread d, and the delay that
       the placement adds is x = L - w (Tap Window; Registers, Descriptor
       and Streams).
     - chest ``dft_window_backoff`` (not yet run)
   * - DR22
     - A set whose forward pass clips. The architecture counted the
       saturation but did not say whether the set was used, and the clipped
       values lie at the strongest subcarriers, where the cubic value is
       good.
     - medium
     - A set with a saturated item in its inverse pass or in any forward
       pass is refused and counted, and the previous set stays in use. The
       clamp of the final rounding is not a saturation, because it acts
       only at v = 131,070 and 131,071 with an error of one LSB (Forward
       Passes).
     - chest ``dft_residue_scale`` and ``dft_refused_sets`` (not yet run)
   * - DR23
     - N 4,096, G 2 (M 2,048). With h(M) = 6 a single kept tap at 2^14 is
       stored as 256, so a flat channel is held with about 8 bits. With a
       double-precision transform in place of the engine, a single integer
       path is 51 dB below the float chain's set, against 88 dB at N 1,024
       and G 4.
     - low
     - None in release 1.1. The schedule stays chosen by M, and the loss is
       a stated limit (Forward Passes). A schedule chosen by the set's
       exponent b, one for all G passes, would keep the cubic path's
       precision and remains open, with the antenna figures of DR27.
     - chest ``dft_set_every_size`` (not yet run)
   * - DR24
     - Large build, N 1,024, D 6 (M 512), L 64, K 1. The inverse pass of
       preamble P0 saturates, with its res_done about 7,970 cycles after P0.
       If the forward passes still run, the engine is busy up to 14,224
       cycles and P1, 8·1,087 = 8,696 cycles after P0, is skipped, so frame 2
       has no set. If they are dropped, P1 takes a snapshot and publishes.
       The specification allowed both, so a model and an RTL could differ in
       the skip and abandon counts and in the DFT items of whole frames.
     - high
     - The unit checks res_sat_count in the cycle after every res_done. At
       the first non-zero count, the set's end cycle, it raises DFT_REFUSE
       only, pulses eng_abandon and starts no further pass, and the engine
       is idle from the next cycle. An fft_sos in the end cycle still finds
       the set in progress, and a set abandoned in that cycle counts as
       abandoned only (Forward Passes; Reconfiguration, Errors and Reset).
     - chest ``dft_residue_scale``, top ``dft_short_frames`` (not yet run)
   * - DR25
     - Large build, N 1,024, D 24 (G 8), K 1, L 256, backoff 32 (w 224),
       stored spread 8, B 16, next frame L 16 (w 12). P1 follows P0 by
       1,280 + 1,280 + 12 - 224 = 2,348 groups, 9,392 cycles, and the set
       takes 9,584, so P1 is skipped. The busy-preamble table assumed
       4·(K + 1)·(N + L - 1) cycles and named G 8, K 1 busy only up to
       L 168.
     - low
     - For a frame with a new L or B the bound is 4·(K·(N + L - 1) + N + 7)
       cycles. Large G 2, K 2 is then busy up to L 232 at N 1,024 and 864 at
       N 4,096, large G 8, K 1 at every L, and small G 2, K 1 up to 216 at
       N 1,024 and 376 at N 2,048. The engine stays free from K 3 on. Tests
       take the expected skips from the model (Memories and Cycle Budget).
     - top ``dft_short_frames`` with a change of L at K 1 and at K 2 (not
       yet run)
   * - DR26
     - ``dft_snapshot_schedule`` ran K 1 to 9, while a snapshot at j 8 needs
       K 11. A data set replacing a data set, the budget between two data
       snapshots and a capture while the earlier data set is the front were
       never tested.
     - low
     - K runs from 1 to 12, and the half that every symbol from j 5 to j 12
       reads is checked (Tests of Release 1.1).
     - chest ``dft_snapshot_schedule`` (not yet run)
   * - DR27
     - The 35 dB float criterion named neither the antennas nor an input
       level. Per antenna it fails, because one schedule and one exponent
       serve every antenna. At N 4,096 and D 6 a noiseless 9-path channel
       with W 125 gives -40.8 dB on the antenna that sets b, -20.8 dB on an
       antenna 20 dB weaker and -11.0 dB at 30 dB, and at N 1,024 and D 12
       -35.1 dB at 20 dB. A single antenna at a grid magnitude of about 500
       gives -33.6 dB.
     - low
     - The criterion holds for a largest grid component of at least 2^13. It
       is pooled over the antennas, and each antenna's error is bounded
       against the strongest antenna's rms, both at 35 dB. The worst pooled
       error of 600 random sets at M 2,048 at that level was -39.6 dB in a
       bit-level model. The weak-antenna loss is stated with DR23, which
       stays open (Tests of Release 1.1).
     - chest ``dft_set_every_size`` (not yet run)
   * - DR28
     - N 4,096, D 6, L 256, static channel, K 8. Data symbols 1 and 2 of a
       frame read the set taken at symbol 4 of the frame before, whose slope
       reference is that frame's tracked slope (14.178 samples). Their own
       predicted slope starts from the new preamble's R0 (13.931 samples),
       so the read path takes the difference of 0.25 sample as a window move
       and turns the band edge by 0.63 rad. The estimate of those symbols
       falls to -8.8 dB of \|H\|² against -26 dB on the other DFT symbols
       in the bit-exact model of the estimate sets.
     - high
     - Not built. The slope is to be kept on the per-lock scale as the phase
       is: an offset cleared with Φ and advanced at each preamble by the old
       trackers' predicted slope minus R0, stored with each set's slope
       reference and added on the read path.
     - chest ``dft_read_alignment`` and the benefit target (not yet run)


Review of the DC Gear Change
============================

The DC removal was changed to settle in a search gear while the receiver does
not track, to step up one gear per own time constant after lock, and to hold
acquisition while the estimate settles. The change was reviewed before its
RTL was final, against the requirements and the specifications. DG1, DG4, DG6
and DG7 were fixed in the specification and the RTL, and DG2 later by the DC
share test of acquisition. DG3 and DG5 are limits stated in the
specification and listed as known issues. The table
gives the findings.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DG1
     - N 256, locked at gear 14, a 5 % offset step while tracking with noise
       of 92 LSB rms, then a loss of lock through ``in_ovf``, ``in_lop`` or
       RX_ENABLE. The first search sums pair samples read at the search gear
       with older ones read at gear 14, where the residual is still whole.
       The metric reached 0.39 at N 256 and 0.42 at N 1,024 and the receiver
       locked on the offset in 20 of 20 trials at each N.
     - serious
     - A fall of ``seq_lock`` limits the hold count to 3N/2 - 8, so at most
       N/2 + 8 groups of hold remain and the restart comes about N/2 + 8
       groups after the first group read at the search gear. A full hold of
       2N would miss the next preamble at K = 1.
     - checkers ``a_dc_hold_len`` (input) and ``a_hold_restart`` (acq), no
       unit test yet
   * - DG2
     - An offset change with a finite rise (time constant N/8 or longer), a
       ramp or two steps in a row while searching. The residual falls at the
       rate of the change, not of the gear, and its run passed the plateau
       test in every trial of these cases.
     - serious
     - Fixed later by the DC share test of acquisition (acquisition
       specification, DC Share), which rejects these runs at Ta 0.25 and
       above. A rejection test at the lag N/4 was not built.
     - ``make study-dc``, ``acq/dc_pulses_in_search``,
       ``top/dc_pulses_in_search``
   * - DG3
     - N 4,096 with ACQ_THRESH 0x1A00 (Ta 0.10). A 5 % step after the hold
       gave 72 and 79 reported runs in 60 steps with noise of 92 and 300 LSB
       rms, because Ta lies below the search gear's ceiling of 0.135.
     - serious
     - Not built. The specification and the register description state that
       the protection holds for Ta above 0.1353, and the issue is listed.
     - none
   * - DG4
     - Large build run on antenna 0 alone, antenna 1 enabled at a search
       start. Its integrator held zero while it was off, so its 5 % offset
       appears in full without a hold, and a preamble 8 groups later gave a
       coarse CFO error of 0.0078 subcarrier at N 256 against 0.0014 without
       the offset.
     - minor
     - A search start whose newly taken enable differs from ``in_ant_en``
       starts the 2N hold like the other events.
     - checker ``a_dc_hold_len`` (input), no unit test yet
   * - DG5
     - Noiseless, one path, data symbols before the preamble. The search
       gear's state from the data decays over the preamble's first half, so
       the angle of P on the plateau errs by up to 0.003 subcarrier at N 256,
       against the 0.0005 that the acquisition specification gives at its
       input.
     - minor
     - Not built. The acquisition specification states its figures at the
       taps and gives the figures through the search gear beside them
       (``make study-dc``). The issue is listed.
     - ``make study-dc``
   * - DG6
     - With K = 1 the frame after the lock frame is skipped as well, so the
       first demodulated preamble lies 3.0N after lock, not 0.75N, and the
       gear-up table gave the wrong content there.
     - minor
     - The table gives K 1 at 3.0N and K 2 at 1.875N, and the study's
       points were corrected.
     - ``make study-dc``
   * - DG7
     - The register description gave (2^k - 64)/256 FFT lengths to reach k
       and a search time constant of a quarter FFT length, both wrong for k
       from 1 to 5.
     - minor
     - Both are written with min(k, 6).
     - none (text)


Review of the First-Estimate Stand-In
=====================================

Window control takes the best subblock in place of the first estimate's run
when the timing maximum lies at or past the run's prefix end (Window Control,
First Estimate). The rule was reviewed after its RTL, on the bit-exact
correlator model with flat and exponential channels at N 256 and 1,024. The
review worked its high-SNR and dispersive cases without a fault and found the
case in the table. The rule was kept, because over the same first estimates
it halves the steps taken far from the prefix, and the fix was not built.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - WR1
     - N 1,024, L 8, B 8, 5 dB, flat channel, acquisition 40 samples late.
       The genuine run covers the true prefix at -40 to -32, and a data
       position at +60 is the maximum. The stand-in steps the schedule 100
       samples late into the next symbol, and no later region holds the
       prefix. Of 386 first estimates with a run at that point, the rule
       turns 10 correct steps into steps 15 to 100 samples late and repairs
       26.
     - high
     - Not built. When the run and the maximum disagree, the schedule would
       take no step and the next symbol would be issued as a widened first
       region, stepping only when two first estimates agree. The issue is
       listed.
     - win ``first_genuine_run_late_max`` (listed as failing)

Review of the Release 1.0 Fault Mends
=====================================

Four mends of release 1.0 change rules of the architecture: the noise weight
of the estimator's antenna sums, the usable-symbol gate and the rate
conversion of its trackers, the window target without an ISI-free region,
and the DC share of an acquisition run. A recovery rule for a schedule far
from the prefix and a DC measurement aligned to the FFT window were also
proposed. Each proposal was reviewed before its RTL by a reviewer who had
no part in it and got the specifications, the proposal and the failing
cases. The tables give the findings, the fixes made in the specification and
the RTL, and the reason where none was made.

The first table gives the findings on the channel estimator's trackers.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TK1
     - K 6, 9,000 LSB rms on data symbols 3 and 4 of a frame. The time
       filter writes their pilots into the estimate RAM before the gate
       decides, so data symbols 5 and 6 of that frame read noisy pilots
       (301 and 281 of 768 decisions wrong in release 1.0).
     - critical
     - None. An undoable pilot write needs a second copy of a grid phase's
       words and labels, which is not built. Listed as a known issue.
     - top ``noisy_data_symbols_same_frame`` (listed)
   * - TK2
     - Item case of a 4 dB and a 24 dB antenna. The correlator and
       acquisition sum their timing and carrier terms over the antennas
       without noise weight, so the NCO increment differs and the combined
       SNR stays 0.34 dB below the strong antenna alone.
     - critical
     - The estimator's sums are weighted. The correlator and acquisition
       sums are not changed and are listed as a known issue.
     - top ``combining_noisy_antenna`` (listed)
   * - TK3
     - N 256, D 24, one antenna, an outage of three preambles. The gate
       statistic's noise-only tail depends on the pilot count and on stale
       weights, so about one noise symbol in 5,000 passes the proposed level.
     - serious
     - The antenna term is min(L2(ΣE) - L2(Emax), L2(a)), and Q_USE (9,024)
       is chosen on held-out cells against 10^-6 noise-only passes per
       symbol, with 8 and 9 pilots and stale weights (``make study-track``).
     - top ``outage_noise_rates``, model ``test_chest_tracking``
   * - TK4
     - An antenna enabled at a search start keeps a noise value from while
       it was disabled, so the first seed takes it alone.
     - serious
     - Every weight shift is 0 from reset or an enable change until a
       preamble has measured every antenna.
     - model ``test_chest_tracking``
   * - TK5
     - Equal antenna noise at 9 pilots gives a shift of 1 on about 5 % of
       symbols, so the seed calibration would not hold.
     - minor
     - The shift is rounded down.
     - model ``test_chest_tracking``
   * - TK6
     - The rate conversion reads the old N after the symbol start has
       overwritten it.
     - minor
     - The old and new L indices and the shift are latched at the preamble's
       symbol start.
     - top ``new_n_sampling_offset``

The second table gives the findings on window control.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - WV1
     - L 32, B 8, flat channel, first estimate taken from the best subblock,
       which is the first one in the prefix. A guard of min(B/2, L/2) puts
       the window at the prefix start at backoff 8 and 8 samples into the
       previous symbol at backoff 16.
     - serious
     - Without an ISI-free region the window is placed from the held prefix
       end L + E, at L + E - min(backoff, B/2) with the symbol's own L and B,
       and the stored spread is not read. E takes a later best-subblock end
       at once and an earlier one by one sample per used estimate.
     - top ``noisi_prefix_change``, win ``noisi_subblock_change`` and
       ``noisi_prefix_end_error``
   * - WV2
     - Proposed loss of lock on a mistimed preamble. At Ta 0.25, N 256, L 8,
       one antenna and 5 dB, 10 of 3,000 checks fall beyond the bound, so
       LOL_COUNT 1 drops good locks.
     - serious
     - The rule was withdrawn. No recovery rule is built, and the case is
       listed as a known issue.
     - top ``late_lock_step_recovered`` (listed)
   * - WV3
     - The same rule with a DC step in lock. The residual keeps the run above
       Ta past 2N groups, so every check would be missed.
     - serious
     - As WV2.
     - top ``dc_step_in_lock``
   * - WV4
     - Result time of the check, split lock step, N change, K 1.
     - none
     - No fault found.
     - none
   * - WV5
     - A schedule 56 samples late is within the acquisition bound, so no
       single check can see it. An average of the check position over 16
       preambles would.
     - remark
     - Recorded in the known issue.
     - none

The third table gives the findings on the DC share and on the carrier-offset
case of the DC removal.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DV1
     - DC_SHIFT 0 with the same static offset on every antenna. The share
       is A·c²/(s² + c²), so at 4 antennas no preamble is found from an
       offset of 0.2 of the signal rms.
     - serious
     - The share is not formed while DC_SHIFT is 0.
     - acq ``dc_pulses_in_search``
   * - DV2
     - Ta between 0.1353 and 0.25. Pulse runs still pass (3 of 689 at 0.20,
       17 of 814 at 0.1353).
     - serious
     - None. A test keyed on the change of the search-gear estimate is not
       built. Listed as a known issue.
     - none
   * - DV3
     - The same channel on every antenna. A preamble run reached a share of
       0.107, 0.7 dB under the level.
     - minor
     - Stated in the acquisition specification. Per-antenna sums are not
       built.
     - none
   * - DV4
     - Carrier offset 0.9 subcarrier. A DC estimate summed over the FFT
       window after derotation is orthogonal to every data subcarrier and
       leaves -41 dB on subcarrier -1, so the argument that no estimate
       ahead of the FFT can meet the case is false.
     - serious
     - The argument was removed. The aligned estimate is not built, and the
       case is listed as a known issue.
     - top ``dc_gear_up_carrier_offset`` (listed)
   * - DV5
     - Widths at N 4,096, integer form, one antenna disabled.
     - none
     - No fault found.
     - none
   * - DV6
     - A DC step of 0.5 of the signal rms within N groups before every
       preamble.
     - minor
     - Stated as a limit in the acquisition specification.
     - none

Second Review of the Release 1.0 Fault Mends
============================================

Five further changes were proposed for the faults that the first mends left
open: a window target without an ISI-free region taken from the measured
prefix end, a DC removal measured over the FFT windows in lock, a DC test of
search runs that holds below the reset threshold, noise weights for the
acquisition and correlator sums over antennas, and a loss of lock on a
schedule far from the prefix. Each was reviewed by a reviewer
who had no part in it, against the specifications, the proposal and its study,
with float and bit-exact model runs of their own. The first two were built and the last three were not.

The first table gives the findings on the window target without an
ISI-free region, L + e - min(backoff, B/2) with e the prefix-end error of the
last used estimate. The review also checked the deeper grid-word queue of the
channel estimator and found it sufficient on both builds.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - WE1
     - N 256, L 32, B 8, 256-QAM, noiseless, an echo 3 dB weaker at 28, N 512
       from frame 3. Subblocks over the echo's ISI score alike, so one best
       subblock read e = -20 and the new preamble and four data symbols were
       placed 20 samples into the ISI (2,239, 1,381 and 108 of 33,280
       decisions wrong in frames 3 to 5 on the small build).
     - serious
     - The prefix-end error is held: a later end is taken at once, an earlier
       one lowers it by one sample per used estimate. A window can still start
       one sample into the ISI where the ISI-free run is only B/2 (listed).
     - top ``noisi_echo_new_n`` (listed), win
       ``noisi_early_subblock_at_change`` (listed)
   * - WE2
     - N 256, L 8, B 8, K 16, 400 ppm with an echo. No estimate has an
       ISI-free region, so the schedule is never moved and windows start 1 to
       4 samples before the true prefix from about 90 symbols on. The release
       placement does the same.
     - serious
     - None. Listed as a known issue with the figures of ``make
       study-win-drift``. A schedule move in the no-ISI state was not designed.
     - none
   * - WE3
     - The unit tests' stand-in always ends its best subblock at the true
       prefix end, so no test could fail on WE1.
     - minor
     - A unit test with early best subblocks and a top-level test with an echo
       inside the prefix were added.
     - as WE1
   * - WE4
     - The release 1.1 specification still placed a FLAG_NOISI window from the
       stored spread.
     - remark
     - The DFT-domain specification states the held prefix end.
     - none

The second table gives the findings on the DC removal measured over the FFT
windows in lock. The proposal summed every placed window on the TD bus, which
is bin 0 of its FFT and orthogonal to every data subcarrier, turned the sum
by the NCO angle at the window centre, scaled it by 1/h(ε) from a table and
applied one update per window. The review reproduced the proposal's float
figures within 1 dB and found the loop algebra, widths, table and event queue
sound.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DW1
     - Large build, 3 or 4 antennas, L 8 or 16. The next window starts
       adding into an antenna's sum 32 to 76 cycles after the last one, before
       the sequencer has read antennas 2 and 3.
     - serious
     - The sums move to a hold bank after each window, and a preamble's
       first half at its half point. Bound checkers hold both deadlines.
     - top ``throughput_decoder_stalls``, checkers ``a_dcw_hold_free`` and
       ``a_dcw_half_done``
   * - DW2
     - Front end 6 dB above the per-component rms, so every window holds a
       clipped sample. An update skipped on any clip is never taken, and the
       search estimate stays for the whole lock.
     - serious
     - Clipped samples stay in the sums, and an antenna's update is skipped
       only above N/8 clipped samples in the window.
     - input ``dc_window_clip_limit``
   * - DW3
     - Offsets of 0.9 subcarrier with DC_SHIFT 12 or 13, or long frames. Data
       windows, whose h² is 16 dB below a preamble half's, take the same gain
       and put the estimate's noise at +1.4 to +3.4 dB of the channel noise on
       subcarrier -1 at 5 dB for the whole lock.
     - serious
     - Above 0.625 subcarrier data windows are measured only before the first
       preamble of a lock. The gain is h²/Wt with a weight sum that decays at
       the per-sample time constant, and the spacing rule is removed.
     - top ``dc_gear_up_offset_sweep``, ``dc_window_offsets_qam1024``,
       input ``dc_window_offsets``
   * - DW4
     - 5 dB, 0.9 subcarrier. Frames 2 and 3 stay 2 to 4 dB noisier than the
       channel next to DC.
     - minor
     - The h² weighting of DW3.
     - ``make study-dc``
   * - DW5
     - K 1. An update applied one window late leaves the first demodulated
       preamble on the search estimate.
     - minor
     - An update formed in time is applied in the head of the next prefix,
       before its window.
     - top ``dc_gear_up_carrier_offset``
   * - DW6
     - The apply point inside the next body paired prefix and body samples
       across the change, so that symbol's prefix end could read early.
     - minor
     - Otherwise the update is applied at the prefix start of the symbol after
       the next window.
     - checker ``a_dcw_apply_gap``, input ``dc_window_offsets``
   * - DW7
     - An N change with data windows measured took the gain with the new N
       code.
     - remark
     - Each window carries its own N code in its event.
     - input ``dc_window_n_change``
   * - DW8
     - The gating of an update on a clipped sample, a disabled antenna and a
       loss of lock was not stated.
     - remark
     - An update is added whatever the clip of the sample read and dropped when
       window mode ends, and the specification states the antenna gate.
     - input ``dc_window_lock_loss``, ``dc_window_clip_limit``
   * - DW9
     - Which changes of DC_SHIFT restart the window state was not stated.
     - remark
     - Only a lock or a start from cleared integrators restarts it. A change
       between values of 12 or more changes the weights' decay alone.
     - input ``dc_window_shift_changes``
   * - DW10
     - A rounded estimate in every state would change the search-gear figures
       that acquisition was measured through.
     - remark
     - The estimate is read rounded in lock only and floored in search.
     - acq ``sweep_through_search_gear``
   * - DW11
     - The study had one antenna, no N 2,048 and a constant residual CFO, and
       scored no preamble window.
     - remark
     - The study runs two antennas, N 2,048, a residual CFO sweep and preamble
       windows (``make study-dc``).
     - ``make study-dc``

The third table gives the findings on the DC test of search runs (a DC part of
the reference group and a memory of DC-carrying groups over N/2 before a run,
study at ``make study-dc``). The rule was not built, so no fix was made in the
RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DP1
     - A DC step in lock of 8 to 32 signal rms, loss of lock, K 1. The guard of
       N groups after a restart ends while the older half window still holds
       e^-2 to e^-4 of the locked gear's residual, so the memory loads and the
       relock is rejected in 3 to 5 of 64 cases at 8 rms and 59 to 61 of 64 at
       16 rms, against 0 and 20 for the share alone.
     - serious
     - None, the rule was not built. A memory loaded from the newer half window
       alone removed the added losses in the review's draw.
     - none
   * - DP2
     - Calibration. The relock limit of 4 rms was set after the calibration
       table was seen, preambles on the target were measured at 5 dB only, and
       the margin of the DC-part level rests on a largest value of 0.058 where
       coherent antennas reach 0.077.
     - serious
     - None. A new calibration needs its criteria fixed first and a fresh
       target draw.
     - none
   * - DP3
     - N 256, four antennas on the same exponential channel, 30 dB. The memory
       rejects 8 of 300 preambles that the share passes, because the groups at
       the data-to-prefix boundary within N/2 before the run reach a share of
       0.126 to 0.181.
     - serious
     - None, as DP1.
     - none
   * - DP4
     - Runs caused by DC still pass on the target set (5 at Ta 0.1353, 2 at
       0.15), while the proposal removed the register caveat.
     - serious
     - The caveat stays in the register description, and the shortfall is a
       known issue (DC pulses while searching below the reset threshold).
     - top ``dc_pulses_in_search_low_thresh`` (listed)
   * - DP5
     - The proposed limit text for a DC step in search before a preamble was
       wrong for one antenna and for steps of 8 to 16 rms.
     - minor
     - The acquisition specification gives the reach of the present share by
       step size and antenna count (``make study-dc``).
     - none
   * - DP6
     - The memory count was not cleared at a restart, so after an N change in
       search runs stayed rejected for about 5 FFT lengths.
     - minor
     - None, as DP1.
     - none
   * - DP7
     - Top-level cases at 0x2666 judged a noise draw, since noise alone gives
       about 0.5 runs per stream there.
     - minor
     - None, as DP1. The listed top-level test runs at 0x3333 and 0x2400.
     - none
   * - DP8
     - The four products and two squares of the DC-part test equal one product
       of two squared magnitudes already formed.
     - remark
     - None, as DP1.
     - none
   * - DP9
     - Two statements of the acquisition specification were false for the
       present share: a transmitter carrier 9 dB below the signal is rejected
       in some preambles, and coherent antennas lose preambles.
     - remark
     - Both statements were replaced by the figures of ``make study-dc``, and
       the known issue of coherent antennas gives them.
     - none

The fourth table gives the findings on noise weights for the acquisition and
correlator sums (shifts 2^-u from each antenna's noise E - \|P\| at lock, carried
with the plateau reference into the correlator, study at ``make
study-weights``). The rule was not built.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AW1
     - A best antenna at 6 to 10 dB and one to three antennas 20 dB noisier. A
       weight of 1/σ² leaves a noise-dominated antenna 1 to 2.4 times the best
       antenna's noise in a correlation product, so 23 of 25 regions have no
       ISI-free region and the combined SNR falls up to 7.4 dB below the best
       antenna alone.
     - critical
     - None, the rule was not built. A weight that falls with the antenna's own
       SNR, such as \|P\|/(E² - \|P\|²), is the form to study.
     - none
   * - AW2
     - An enabled antenna without signal and with less noise than the live one
       became the reference and shifted the live antenna down (4.45 against
       6.79 dB of the release).
     - critical
     - As AW1.
     - none
   * - AW3
     - Antennas with a weak channel or without signal at equal noise get no
       weight, so the release fault stays for them.
     - serious
     - Listed as a known issue of the present design (Correlator and
       acquisition sums over antennas without noise weight).
     - none
   * - AW4
     - A weighted DC share caps a noisy antenna's share at about 2^-u, so DC
       pulses on that antenna in silence were reported as preambles (12 of 13).
     - critical
     - As AW1. A share formed per antenna from unweighted sums rejected every
       pulse.
     - none
   * - AW5
     - Rounding and the choice of weight were decided on the realizations whose
       figures were reported, and the floor F was never varied.
     - serious
     - As AW1.
     - none
   * - AW6
     - The listed case has no carrier offset, so it cannot tell a working fine
       CFO loop from none.
     - serious
     - As AW1. A test with a carrier offset must count regions without an
       ISI-free region and the CFO estimates taken.
     - none
   * - AW7
     - Equal noise does not guarantee u = 0, so the proposed assertion would
       fire on the target case.
     - minor
     - As AW1.
     - none
   * - AW8
     - The latencies of the found event, the check result and the correlator
       estimate were not restated, and the lag of three groups was defined for
       continuous input only.
     - minor
     - As AW1.
     - none
   * - AW9
     - Flooring each shifted per-sample term biases the CFO sum by about
       9·10^-5 subcarrier.
     - remark
     - As AW1.
     - none

The fifth table gives the findings on a loss of lock when acquisition's
preamble check, timed at the run's peak (largest a/b), shows the schedule far
from the prefix, on one clean check (a/b of 3/4 or more beyond L/2 + B/2 + 24)
or on the mean of 16 checks (beyond L/2 + B/2 + 8), study at ``make
study-check``. The rule was not built.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LS1
     - N 4,096, L 128, B 8, paths at 0 and 112 with the first path 7.5 dB
       below the echo, 16 dB. The run's peak follows the echo, 5 of 196 clean
       checks lie beyond the bound, and both legal locks are dropped. At
       N 1,024, L 64, echo at 56, 13 dB, 11 of 990 clean checks do.
     - critical
     - None, the rule was not built. A single-check rule must be timed from
       the run's rising side, or left out.
     - none
   * - LS2
     - N 256, L 8, B 8. Schedules 9 to 17 samples early or 9 to 14 late give
       block means inside the bound while every window lies 1 to 9 samples
       outside the prefix, so these lost schedules are never dropped.
     - serious
     - As LS1. The known issue of a schedule far from the prefix stays.
     - none
   * - LS3
     - Frame-by-frame changes of L clear the block of 16, so below about 13 dB,
       where no check is clean, a lost schedule is never dropped.
     - serious
     - As LS1.
     - none
   * - LS4
     - L 8, B 8, 400 ppm. Windows leave the prefix at the sixth preamble, the
       drop comes at preamble 18 to 33, and the cycle repeats after each
       relock. The study never moved the schedule by drift.
     - minor
     - As LS1. The drift case is listed (Sample-clock drift without an
       ISI-free region).
     - none
   * - LS5
     - Ta 0.1353, K 1, N 256. About 10 % of drops lose one more frame than
       stated.
     - minor
     - As LS1.
     - none
   * - LS6
     - The false-drop bounds treated the checks of one lock as independent,
       and 1.9·10^-4 per check would still allow about 35 drops a second at
       N 256, K 1.
     - minor
     - As LS1.
     - none
   * - LS7
     - The study ran Ta 0.25 only.
     - remark
     - As LS1.
     - none
   * - LS8
     - The proposal did not list the N 4,096 case of the late lock step.
     - remark
     - As LS1. That case is listed with ``top/late_lock_step_recovered_n4096``.
     - none

The sixth table gives the findings on a committed pilot write in the channel
estimator: two slots of the estimate RAM with a pointer per grid phase, a data
symbol's pilots written to the spare slot and committed only when their noise
lies at most Q_DROP above a reference taken at the last preamble, with the
smoothed noise and the gain exponent held on a refusal (study at ``make
study-commit``). The slot scheme was found free of read-write hazards and the
memory figures right. The rule was not built.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PC1
     - Two antennas at 35 dB, K 6, noise of 5 dB on antenna 1 from data
       symbol 3 on. The held noise keeps that antenna's weight, so the test
       fails on every later symbol and holds the noise again. Symbols 5 and 6
       lose 1,010 to 1,597 decisions at N 1,024, 64-QAM, against 0 to 70 in
       the release.
     - critical
     - None, the rule was not built. The smoothed noise must follow every
       symbol that updates.
     - none
   * - PC2
     - The reference was summed with the preamble's antenna weights and the
       test with the data symbol's, so the first frame after a reset or an
       enable change loses the protection.
     - serious
     - As PC1.
     - none
   * - PC3
     - A drift not yet learned by the trackers counts as noise, so every data
       symbol of the first frame is refused at 100 ppm (N 256) and more
       decisions are lost there than in the release.
     - serious
     - As PC1.
     - none
   * - PC4
     - Refused symbols still train the rates, so rate errors grow and survive
       the next preamble (64 against 0 wrong decisions in the next frame at
       64-QAM).
     - serious
     - As PC1.
     - none
   * - PC5
     - 64-QAM symbols after refused noisy symbols still lose 4 to 32
       decisions, not only 1024-QAM ones, while the proposal removed the known
       issue.
     - serious
     - The known issue stays.
     - top ``noisy_data_symbols_same_frame`` (listed)
   * - PC6
     - The rule was chosen with figures computed on the check set only, on
       cells without the causes of PC2 and PC3.
     - serious
     - As PC1.
     - none
   * - PC7
     - The refusal of a DFT snapshot already in its inverse pass was not
       specified.
     - minor
     - As PC1.
     - none
   * - PC8
     - The gain exponent would be formed from the old noise unless its step
       reads the new temporaries.
     - minor
     - As PC1.
     - none
   * - PC9
     - The rule text let any data symbol commit, the proposed assertion fails
       at a reset, and the low-SNR test's pass depended on the seed.
     - remark
     - As PC1.
     - none

Third Review of the Release 1.0 Fault Mends
====================================
.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - N 256, B 8, K 2, L alternating 8 and 16 every frame. No epoch holds M
       symbols, so no estimate is used, the lock step never completes and
       none of 33 symbols is demodulated in 6 of 6 draws while the lock is
       kept.
     - critical
     - None, the rule was not built. The hold for the refined step must be
       bounded by the epoch length.
     - ``make study-noisi-schedule``
   * - W2
     - N 1,024, L 64, B 8, paths at 0 and 56 with the first 7.5 dB below the
       echo, 13 dB. Subblocks up to the echo delay past the prefix end score
       alike, the widened regions read 24 to 44 samples late against the
       limit B/2, and legal locks are dropped in 5 of 14 draws. Legal locks
       with an ISI-free run of B/2 are dropped in 4 of 12.
     - critical
     - As W1. A loss-of-lock reading must be one that an echo up to L cannot
       move.
     - ``make study-noisi-schedule``
   * - W3
     - N 1,024, L = B = 16, paths at 0 and 12 with the first 6 dB below,
       noiseless. The refined step follows the echo and moves a schedule that
       lay on the prefix 8 samples late, so 35 of 35 windows lie outside in
       4 of 4 draws.
     - serious
     - As W1. Refinement and moves need the earliest subblock within a
       margin of the best one.
     - ``make study-noisi-schedule``
   * - W4
     - The ISI-free run of B/2 across an N change (4 of 12 pass) and the
       drift at L = B (4 of 12 pass) are not mended. The B/2 grid of the
       correlator's positions cannot place a window in a run of B/2.
     - critical
     - As W1. A finer measurement (positions on a B/4 grid in no-ISI
       regions) is needed.
     - top ``noisi_schedule_echo`` and ``noisi_schedule_drift`` (listed)
   * - W5
     - An N fall at a frame boundary in the no-ISI state, such as N 4,096,
       L 8, B 8 to N 256 on the large build, needs N' >= 2B + 2B' + V + V'
       for the correlation order, so the new frame's preamble is skipped and
       its frame is not demodulated.
     - serious
     - As W1.
     - none
   * - W6
     - The selection key was changed after target figures had been printed,
       drops of the short family were outside it, and the loss-of-lock rule
       was scored after the run and not inside the loop.
     - serious
     - As W1. A new calibration must fix its key first and draw new seeds.
     - none
   * - W7
     - Refinement parts below -128 or above STEP_MAX, which defer or split
       the step, were not modelled, so the figures of later demodulation are
       understated.
     - minor
     - As W1.
     - none
   * - W8
     - The draft specification left the tracking-only symbols, the DC
       windows and the region strobe lead wrong for a two-stage lock step.
     - minor
     - As W1.
     - none
   * - W9
     - Every lock would start demodulation 1 to 1.6 frames later at M 4 and
       about 8 frames later at M 16 and K 1.
     - remark
     - As W1.
     - none

The second table gives the findings on SNR-aware antenna weights for the
acquisition's sums: a shift per antenna from |P|/(E² - |P|²) formed on
each group's own sums, antennas without signal placed 8 steps below the best
live one, the shifts carried with the plateau reference to the correlator's
CFO sum, and a per-antenna DC share (study at ``make study-wts``). On its
target draws the listed case of a 24 dB and a 4 dB antenna still missed the
strong antenna alone in 3 of 12 draws on each build, and those losses lay in
the front end. The rule was not built.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SW1
     - Noise alone, N 256, four antennas. The antenna whose noise passes the
       debias level takes every weight, so the metric becomes that antenna's
       own, and 85 runs are reported at ACQ_THRESH 0x2400, 92 at 0x22A6 and
       7 at 0x3333 in four streams, against none for the release sums. With
       two antennas there are 74 against 2 at 0x22A6.
     - critical
     - None, the rule was not built. The search decision must keep the
       release sums.
     - ``make study-wts``
   * - SW2
     - N 512 and 2,048, one live antenna and three silent ones with 20 dB less
       noise. The debias level is one noise rms there, so a silent antenna
       shows a signal in about 37 % of groups and takes the weight. The
       position error grows from 4 to 36 groups at N 2,048 and 15 dB.
     - serious
     - As SW1.
     - ``make study-wts``
   * - SW3
     - Four equal antennas at N 256 and 5 dB. The shifts differ from group to
       group, so every stream differs from the release (position 10 against
       12).
     - serious
     - As SW1. Equal antennas must give the release arithmetic.
     - ``make study-wts``
   * - SW4
     - The listed case misses in 3 of 12 target draws, as the earlier
       SNR-aware rule did. With acquisition and the correlator fed by the
       strong antenna alone the same draws meet the rule.
     - critical
     - As SW1.
     - top ``combining_noisy_antenna`` (listed)
   * - SW5
     - The count of losses after the FFT included a draw whose loss lay two
       thirds in the front end.
     - minor
     - As SW1.
     - none
   * - SW6
     - The weights would move ``acq_found`` from 36 to about 50 cycles and
       the check result from 14 to about 28, which the study did not model.
     - minor
     - As SW1.
     - none
   * - SW7
     - Two constants came from a selection run whose candidates are not in
       the study.
     - minor
     - As SW1.
     - none
   * - SW8
     - On the large build the weights take 13 cycles, more than three groups,
       so two copies of the sums may not suffice.
     - remark
     - As SW1.
     - none

The third table gives the findings on a first-frame gear of the estimator's
slope loop: gains of 1/2 and 1/4 in place of 1/4 and 1/16 during the frame
after a rate restart, above a preamble S/N floor of 31, 25 and 19 dB for
one, two or three, and four antennas (study at ``make study-seed-class``).
Its study found that the seed gate's noise prediction overstates the true
noise of the dropped seeds 2 to 2.7 times and that gate constants per
antenna count overfit their calibration set. The gear was not built.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - The floor is taken on the preamble S/N, which counts the drift's own
       interference as noise, and its weakest cell sets it for every N. At
       N 512, four antennas, -282 ppm and 20 dB the S/N is 18.9 dB against
       the floor of 19.0 dB, and with one antenna at 282 ppm on a noiseless
       channel 25.6 dB against 31 dB, so the gear is off where the drift is
       largest.
     - critical
     - None, the gear was not built.
     - top ``slope_seed_offsets`` (listed)
   * - G2
     - The floors were chosen on one draw set and not checked on another.
       On a second set the four-antenna floor misses its own limit (N 256,
       D 24, 19 dB: 0.0196 against 0.016 rad per symbol).
     - serious
     - As G1.
     - ``make study-seed-class``
   * - G3
     - Without the floor: one antenna, N 512, D 24, 5 dB, no drift, K 1. Each
       frame takes one slow update, so the added rate noise decays by 15/16
       per frame, the band-edge error of frames 2 to 4 is 0.218 against
       0.073 rad rms, and 6.6 % of symbols pass the QPSK half margin against
       none.
     - critical
     - As G1.
     - ``make study-seed-class``
   * - G4
     - The pass criterion of 99 % of draws within tolerance is met only by
       the noiseless loop. With measurement noise the large-build case
       reaches 63 % with the gear and no floor.
     - serious
     - As G1.
     - ``make study-seed-class``
   * - G5
     - At K 1 and K 2, 282 ppm and N 512 neither variant helps (3.5 % and
       2.0 % of draws within tolerance).
     - minor
     - As G1.
     - none
   * - G6
     - The 400 ppm target at N 256 holds in 87.5 % of draws with the gear and
       67.5 % without, so its miss must be stated.
     - remark
     - The README results and the known issues state the miss.
     - top ``drift_schedule_moves`` (listed)
   * - G7
     - A noise burst inside the gear frame was not studied.
     - remark
     - As G1.
     - none

The fourth table gives the findings on the DC run test, which replaces the DC
share of search runs: a run is no preamble when the largest half-window
sample sum of its groups, per sample, reaches 3/16 of its largest correlation
(study at ``make study-dc-ratio``). The review ran the study again, added
failing cases on fresh draws (``make study-dc-ratio-cases``) and played the
noise of the listed top-level pulse test without its pulses through the RTL,
where it locks at the same group. The test was built with the fixes below.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DU1
     - Pulses of 2 % of full scale in 600 LSB rms at N 256 and 512, and pulses
       N/8 and N/4 wide, leave kept runs from 0x22A6 to 0x2400 with ratios of
       0.090 to 0.170, below 3/16 and below the preambles' 0.232, so no level
       separates them.
     - serious
     - The rule was kept. The acquisition specification gives the reach by
       pulse level against the noise rms, the register description no longer
       states that every pulse is rejected, and the known issue gives the
       kept runs.
     - ``make study-dc-ratio-cases``
   * - DU2
     - ``top/dc_pulses_in_search_low_thresh`` at N 256 and 0x2400 locks on the
       noise alone, so it cannot show the DC protection, and its listed reason
       named a pulse run.
     - serious
     - The test and its entries stay, with the reason rewritten as a false
       alarm of the threshold on noise. The specification states when a lock
       is caused by a DC change (no lock of the same noise alone within
       N/32 + 8 groups), and a known issue gives the noise-alone run rates.
     - top ``dc_pulses_in_search_low_thresh`` (listed), top noise-twin test
   * - DU3
     - A unit test of the 13 target pulses does not fail on the share, which
       rejects every target run.
     - serious
     - The unit tests take the runs that the share keeps and the run test
       rejects (N 512 and 1,024 pulses, double steps at N 1,024, ramps on four
       antennas), listed by ``make study-dc-ratio-cases``.
     - acq unit tests of the run test
   * - DU4
     - C0 was redefined after a first pass and counted as noise any run where
       the noise alone has one group above the threshold. Runs that a residual
       lengthens from a shorter noise burst were hidden (3 in 10 draws at
       N 256, one antenna, 0x22A6).
     - minor
     - A run is caused by DC when it overlaps no reportable run of the noise
       alone. The lengthened runs are stated in the specification and the
       known issue.
     - ``make study-dc-ratio-cases``
   * - DU5
     - The rule fails its own criteria C1 (2 runs kept) and C4 (relock at
       16 rms, 25 of 64 against 24).
     - remark
     - None beyond DU1.
     - none
   * - DU6
     - The DC bit of the reference unit was left idle with its input tied low.
     - minor
     - The bit and its input were removed in the same change.
     - ``make lint``
   * - DU7
     - The distance from the nearest pulse fall to the noise run of the
       top-level draw was given as 550 groups, where it is 424.
     - remark
     - The figure is not used in the documents.
     - none
   * - DU8
     - The form of the rule was chosen on diagnostic draws that are not part
       of the study.
     - remark
     - The claim was dropped from the documents.
     - none
   * - DU9
     - The exponent difference of the final compare spans about -95 to +107
       and had no stated rule, and zero maxima read as DC.
     - remark
     - The difference is formed exactly in 10 bits and decided by range, and a
       zero Xmax or Ymax leaves the run free of DC.
     - ``vz_acq_dcrun_sva``, acq unit tests of the run test

The fifth table gives the findings on CFO weights for the coarse CFO and the
correlator's fine-CFO sum alone: one shift vector per found run from the
per-antenna sums of its best group, with weight ρ/(σ²(1 + 2ρ)), a weighted
best group and run sum restarted at each change of the vector, and the
vector held through the lock, while every search decision keeps the release's
equal weights (study at ``make study-cfo-weights``). On its target draws the
listed case met the strong antenna alone in 24 of 24 runs, against 2 for the
release, and equal antennas matched the release. The review asked for the
fixes below. With the first of them the rule met the listed case in only 4
of 24 target runs, because the release reference group, picked on equal
weights, lies off the strong antenna's plateau, and no lock option met the
fading case. The rule was not built.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CW1
     - A weighted best group restarted at a change of the vector can land on
       the run's flank. On one draw with a 12.3 dB best antenna the coarse
       CFO erred by 581,000 NCO units against 154,000 for the release (8.90
       against 10.59 dB).
     - serious
     - The coarse CFO from the release reference group's own capture,
       weighted by the vector of that capture. With it the listed case
       failed (20 of 24 target runs below the strong antenna alone), so the
       rule was not built.
     - ``make study-cfo-weights``
   * - CW2
     - With a best antenna of 5 to 16 dB beside weak or dead ones the weighted
       coarse CFO is that of the best antenna alone, which is no better than
       the release sum in rms and worse by more than 50,000 NCO units in 15
       to 36 % of draws.
     - minor
     - None, as CW1.
     - none
   * - CW3
     - With three quiet antennas at 12.4 dB the weighted fine-CFO sum cost
       0.28 dB against the release sum at an equal coarse CFO. Not traced.
     - minor
     - None, as CW1.
     - none
   * - CW4
     - The proposal and its study were built on the DC share of search runs,
       which the DC run test has replaced.
     - serious
     - The study was moved onto the DC run test with the fix of CW1.
     - ``make study-cfo-weights``
   * - CW5
     - The weight pipeline after the run's last group moves ``acq_found`` by
       more than the proposal stated, which the study did not model.
     - minor
     - The study delays ``acq_found`` by four groups.
     - ``make study-cfo-weights``
   * - CW6
     - The vector is held through the lock while the preamble checks stay
       unweighted, so a fade of the strong antenna leaves the CFO sum on it
       until the lock is lost.
     - serious
     - A new vector at each confirmed check, or equal weights once a check's
       vector differs, with a fading case in the study. Neither option kept
       the fading case within 0.25 dB of the release.
     - ``make study-cfo-weights``
   * - CW7
     - Noiseless antennas of equal power. E² - \|P\|² is set by rounding
       alone, so the vector is not zero ([13, 0] at N 256, [1, 0] at
       N 1,024) and the coarse CFO differs from the release (0x00024180
       against 0x00024200), breaking the equal-antenna rule.
     - serious
     - None, as CW1. Found by the bit-exact model of the rule written for its
       unit tests, which were not merged.
     - none
   * - CW8
     - Equal weights once a check's vector differs: on a static channel with
       antennas at 24, 4, 14 and 24 dB (N 512, 8 frames) 40 of 70 checks
       differ by one step on the 14 dB antenna, so every lock ends on equal
       weights.
     - minor
     - None, as CW1.
     - none

Review of the No-ISI Schedule Moves
===================================

Five changes were proposed for the windows that nothing moves in the no-ISI
state: the end of the run of positions around the maximum as the no-ISI
prefix end, with two new correlator outputs, schedule moves in the no-ISI
state, a no-ISI target that may pass L, the ISI-free prefix end taken
against the position grid, and a lock-step bound with one more first region.
The review ran the proposal's closed-loop model of the bit-exact correlator
on seeds of its own. The last two changes were built and the first three
were not.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - WD1
     - N 512 then 1,024, L 32, B 8, K 3, paths at 0 and 28 (the second 6 dB
       down), noiseless. Windows outside the ISI-free part after the first
       demodulated frame in 9 of 20 realizations. The reading error, the dead
       zone of the moves and the target margin together exceed the B/2 run,
       and a first estimate read deep in the echo's ISI leaves the schedule
       16 samples early for four frames.
     - critical
     - Not built. A mend needs positions finer than B/2 in no-ISI regions.
       The case stays listed.
     - top ``noisi_schedule_echo``, ``noisi_echo_new_n``, win
       ``noisi_early_subblock_at_change`` (listed)
   * - WD2
     - N 256, L = B = 8, echo at 3, -400 ppm. The guard on late moves stays
       clear while the schedule lies 4 to 6 samples early, so 12 of 119
       windows lie in the echo's ISI.
     - serious
     - Not built. The case stays listed.
     - top ``noisi_schedule_drift`` (listed)
   * - WD3
     - N 1,024, L = B = 16, paths at 0, 6 and 12 at -6, -3 and 0 dB. The run
       of the maximum follows the dominant echo's correlation past the prefix
       end, and the moves take the schedule onto that echo: 9 of 9 draws fail
       against 5 of 9 in force.
     - serious
     - The run of the maximum and the no-ISI moves were not built.
     - ``make study-noisi-move`` (late-echo family)
   * - WD4
     - N 1,024, L = B = 16, paths at 0 and 12, the first 6 dB below. The
       proposal's claim that the placement in force is kept does not hold,
       and L 64 with an echo at 60 is carried further late.
     - serious
     - Claim withdrawn with the rules of WD3.
     - ``make study-noisi-move`` (late-echo family)
   * - WD5
     - N 512, L = B = 32, echo at 5, +400 ppm. The B/4 reading and a dead
       zone equal to the margin put 77 to 123 of 130 windows past the body
       start, against 2 to 47 in force.
     - serious
     - Not built, as WD3.
     - none
   * - WD6
     - The study's seeds, candidates and a run-length rule changed after the
       criteria were declared fixed.
     - serious
     - The built rules' study was committed with its seeds, families and
       criteria before its only run.
     - ``make study-noisi-move``
   * - WD7
     - Failures counted per family can hide a run that passes in force and
       fails with the new rules, and the late-echo draws had no family.
     - minor
     - The study judges the legal families run by run and gives late echoes
       and B 32 with L an odd multiple of 8 families of their own.
     - ``make study-noisi-move``
   * - WD8
     - The model reads case A's jump into the first region only, so the
       retried first region always reads a clean channel.
     - remark
     - Stated in the known issues. The second first estimate is taken
       whatever its size.
     - win ``step_taken_after_set_aside``
   * - WD9
     - Case B's channel at 8 dB and L = B = 8 at 5 dB with M 1: first
       estimates that leave the schedule far off, recovered by neither
       design.
     - remark
     - None.
     - none

The review found no fault in the grid reference (L 88 and L 40 at B 32,
case D in 8 of 8 realizations) or in the step bound and the correlation
order of the retried first region.

Review of the Seed Lag and the Pair Power
=========================================

The slope-rate seed paired grid points λ = 3N/32 apart, as the trackers do.
Every interior point then entered two pairs, the noise of the chain cancelled
along it, and the seed rested on the points at the band edges, where the
drift's own interference is largest. The gate's model of independent pairs
overstated the noise of such seeds 2.3 to 2.7 times and dropped the seeds of
``top/slope_seed_offsets``, and a taken seed still erred by 12 to 13 % rms.
The change pairs the points of a seed 3N/(8d) apart, within half the lag
buffer, and adds the pair power P to the gate. It was reviewed before its
RTL, against the specification, the proposal and its study
(``make study-seed-lag``), with model runs of the reviewer's own. The
proposal had kept the gate's form and a lag of 3N/8 for d of 1 and 2. S1, S2
and S6 changed the design, S3 and S4 the criteria. After the review the
calibration set the slope floor at 0 dB, and the common-phase gate was given a
floor of its own (Seed Calibration). The table gives the findings.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - N 1,024, L 256, D 24, one antenna, d 2, exponential channel, 389 to
       390.6 ppm (0.5 sample per symbol). At a lag of 3N/8 the pair turns by
       0.75π, and noise wraps the angle of Sd. 42 of 1,000 seeds at 2 dB and
       7 at 5 dB were taken with the wrong sign, against at most 1 at λ.
     - serious
     - The seed lag is 3N/(8d), so the turn stays within 0.375π at every d.
       The calibration sets hold 2 and 3 dB and the top tenth of the offset
       range.
     - ``make study-seed``
   * - S2
     - N 1,024, L 128, D 24, one antenna, d 1, 50 to 200 ppm, two paths of
       equal power 1 to 1.33 samples apart. Every pair joins a point of one
       band half to one of the other, so a fade makes every pair strong
       against weak, and the model of the average S/N overstates the
       precision: 24 and 25 of 600 seeds taken and bad at 5 dB.
     - serious
     - The gate adds the pair term 2·L2\|Sd\| - 2·L2(P) + 2048, and the
       calibration sets hold such a channel.
     - ``make study-seed``, chest ``seed_offsets_n512``
   * - S3
     - The loop criterion was scored on a noiseless loop, which G4 had
       named.
     - minor
     - The criterion takes the measurement noise of the trackers' own lag.
     - ``make study-seed-lag``
   * - S4
     - The calibration criterion allowed as many cells beyond P_BAD as the
       release had.
     - minor
     - No cell of the second set may exceed P_BAD, and any that does is
       listed by name.
     - ``make study-seed``
   * - S5
     - Where the lag buffer holds the seed lag below 3N/8 the pairs still
       chain (large build N 4,096 with D 6, small build N 2,048 with D 6).
     - minor
     - The specification lists these cells, and the known issues give their
       share of seeds taken.
     - ``make study-seed-lag``
   * - S6
     - The proposal's text kept the precision of the release, while the
       model and the RTL add 2048·f'.
     - minor
     - Slope Rate Seed states the precision and its band-edge error once.
     - chest ``seed_offsets_n512``, assertion ``a_gate_sums``
   * - R1
     - The lag was chosen on draws that were not reproducible.
     - remark
     - ``seed_lag_study.py --choose`` holds the comparison on its own draws.
     - ``make study-seed-lag``
   * - R2
     - The seed read the lag exponent of the statistics after the next
       symbol start could have changed it.
     - remark
     - The seed holds f' from the preamble's start with log2 d.
     - assertion ``a_seed_lag``

Review of the Antenna Measures
==============================

The table gives the findings on the antenna measures of the acquisition (a
shift vector from each antenna's own best group, the lead antenna's own run
for position, coarse CFO and reference, and the vector weighting the
correlator's terms) and on the estimator's shift for antennas without
signal, reviewed before the RTL was written. Every fix was built.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AV1
     - Equal antennas at 30 to 40 dB, N 256, flat channel. A level from
       R² - \|P\|² with R the larger half energy is set by the random
       imbalance of the two half windows, so one antenna took u = 2 in 4 to
       17 of 60 checks.
     - serious
     - The level uses the Cauchy-Schwarz gap E_cur·E_half - \|P\|², in which
       the signal terms of the half energies cancel.
     - acq ``antenna_checks_in_lock``, ``antenna_lead_and_weights``
   * - AV2
     - Static channel, antenna 1 9 to 14 dB noisier than antenna 0. The
       vector took up to four values over 40 checks, and with the vector in
       the correlator's history key most preambles would empty the history.
     - serious
     - A shift is held while the level lies within half a step of its
       class, and the vector is not part of the history key.
     - acq ``antenna_checks_in_lock``, sbc ``antenna_shift_vector``
   * - AV3
     - A DC step of 0.5 to 2 signal rms on a silent antenna with 20 dB less
       noise in lock. The DC passes that antenna's own test with a/b near 1,
       and it became the lead in 20 of 20 draws.
     - serious
     - An antenna whose capture carries DC by the DC run test on its own
       maxima, or whose own run is longer than 2N, is not visible.
     - acq ``antenna_checks_in_lock``
   * - AV4
     - Antenna 0 at 30 dB and antenna 1 at 15 dB, K 255, 400 ppm, antenna 0
       fades early in a frame. With antenna 1 left out, the correlator had no
       signal until the next confirmed check.
     - serious
     - Far antennas keep the shift 10 in the correlator, so their terms
       carry the estimates after a fade of the lead.
     - sbc ``antenna_far_after_fade``, ``make study-antenna-weights`` (F1)
   * - AV5
     - N 256, B 32, K 1, an antenna 30 dB noisier. The wait for the lead's
       own run, up to N/4, can push the found event past the last moment at
       which the lock frame's first data symbol can be correlated.
     - minor
     - The wait is limited to min(N/4, N/2 - 2B - 32) groups.
     - none
   * - AV6
     - The held-out criterion allowed 2 of 40 listed-case draws below the
       strong antenna alone, and the exploration had looked at the target
       seeds.
     - serious
     - The criterion was made every draw at or above the strong antenna
       alone, and the target seeds are reported apart from the held-out
       draws. One held-out draw in 40 stays 0.02 dB below, with a front end
       equal to the strong antenna's, and is listed as a known issue.
     - ``make study-antenna-weights`` (H1)
   * - AV7
     - A silent antenna in the estimator. With a calibrated S/N mark of
       0.25 or 0.5 in log2, noise alone would pass in 11 % or 0.6 % of
       preambles and make that antenna the reference.
     - minor
     - The mark is fixed at 1 (0 dB S/N per pilot), five standard deviations
       of noise alone at N 256, and is not calibrated.
     - chest ``antennas_without_signal``
   * - AV8
     - The cost was quoted against the small build's cell count, and the
       latencies of the draft differed from the model's.
     - minor
     - The specification gives one latency per event, taken from the
       RTL-checked model.
     - acq unit tests (cycle-exact against the model)
   * - AV9
     - Two noiseless antennas of equal power, one with a DC residual of 3 to
       8 % of rms at the taps. The vector is nonzero, so equal antennas do
       not give the release values there.
     - remark
     - The specification states that a DC residual on one antenna can make it
       not visible or lower its weight.
     - none
   * - AV10
     - The SNR report of the estimator would have changed its meaning for
       unequal antennas under an S/N weight.
     - remark
     - The estimator keeps the noise weights for antennas with signal, and
       the specification states that antennas without signal leave the
       sums, the SNR report and the seed gates.
     - chest ``antennas_without_signal``
