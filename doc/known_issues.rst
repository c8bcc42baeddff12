============
Known Issues
============

.. sectnum::

Open Items
==========

The table lists every failing test, missed target, unbuilt feature and known
weakness of the current design, one line and a reason each. Failing tests
stay in the suite. ``dv/known_failures.txt`` lists each shortfall with its
build and the text of its failure message, so ``make test`` reports it
without failing, while any other failed check of the same test still fails
the run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Delay-spread target missed (``sbc/target_figures``)
     - At the default programming (relative threshold mode, T² 0.94, ISI end
       interpolated in B/8 steps at the subblock centre) the estimate lies in
       [D_ref, D_ref + B] for 93.3 % of symbols against the 95 % target, with the
       window in the ISI-free region for 100 % (``make test-sbc``). The rule and
       its level were chosen on the 100 study realizations (``make study-sbc``,
       mean 85.7 %, 25 realizations at 95 % or more), where the crossing of the
       averaged coefficient still scatters by about one subblock from symbol to
       symbol. The eight further realizations of ``target_figures_realizations``
       give 86.9, 98.4, 78.7, 95.1, 96.7, 91.8, 49.2 and 57.4 %. No other rule was
       tried after the target run.
   * - Delay spread below D_ref on the study set
     - On the exponential test channel at 30 dB, 2.2 % of the study estimates
       lie below D_ref, by up to 8 samples, and at 5 dB 23.4 % do
       (``make study-sbc``). The fixed 30 dB cases never read low: the echo at 87
       gives 96 against D_ref 88 (``top/delay_spread_high_snr``), and
       ``top/delay_spread_shares`` gives no report below D_ref 37 at 30 dB on its
       channel. At the top level the same channel gives 44.4 % of
       the reports below D_ref at 15 dB and all 18 below it at 5 dB (8 to
       32 against 37, ``top/delay_spread_shares``, which prints these shares
       and checks only 30 dB). The MAC should not shorten the prefix on a
       report taken at low SNR.
   * - Worked case in the relative mode
     - The reference paper's case (paths at 0, 64 and 128) gives an ISI end of
       128 in the absolute mode and 132 to 136 at the default programming, because
       the relative mode reports the crossing at the subblock centre. Both lie in
       the eighth subblock after the first, so the ISI region covers eight
       subblocks (``worked_case_default_15db``, ``worked_case_default_30db``).
   * - Drift from lock at N 4,096 (``top/drift_converged_from_lock``)
     - At N 4,096, K 2 and 5 ppm the large build misses 2 of 61,020 decisions
       in frame 3, the second after the first demodulated one, on subcarriers
       -1656 and -1603 at the band edge, where the float chain on the same
       windows misses 1 (``make test-top``). Frame 2 is exact, and the first
       frame misses 2 as its float chain does. No decision next to DC is
       wrong. The test requires exact decisions after the first frame.
   * - EVM after a schedule move at 400 ppm (``top/drift_schedule_moves``)
     - At N 256, L 64, B 8, QPSK, K 16 and 400 ppm either way, one of the four
       small-build realizations misses the target of an EVM after a schedule
       move within 3 dB of the median, with -22.6 against -26.1 dB in the
       first demodulated frame. The four large-build realizations meet it
       (worst -24.2 against -26.4 dB), and no sliced value is wrong in any of
       the eight (``make test-top``). The slope seed taken at lock is measured
       over one symbol and carries the drift's own interference. On the
       windows of the four small-build realizations it errs by 7 to 16 %
       (11.9 % rms, every one high), against 16.7 % rms at the trackers' lag,
       and the failing realization's seed is 15.8 % high. The model of
       ``make study-seed-lag``, with the interference drawn as independent
       noise, gives 5.0 % rms for this case, so it understates the seed error
       at the top level. A seed measured over two symbols would halve the
       error but loses the common-phase seed from 200 ppm up, and was not
       designed.
   * - Deep fades on the 15-path channel (``top/chain_one_antenna_noiseless``)
     - On the noiseless 15-path channel at N 1,024, D 12, the float chain misses
       103 of 48,816 decisions and the design 37, with 164 soft bits zero, all in
       fades 25 to 39 dB deep. Cubic interpolation of the pilot grid cannot follow
       the channel there, and an oracle phase or slope changes nothing. The test
       requires exact decisions. Interpolation windowed by the measured delay
       spread is later work.
   * - Acquisition in the long selection (``make test-top-long``)
     - The long selection passes 17 of 24 cases on the small build and 23 of
       30 on the large (``make test-top-long``). The cases of N 256, L 64 and
       N 512, L 128 fail at every SNR on both builds with 19 to 21 windows
       outside the ISI-free region. There the test channel's last path lies at
       L - 1, 23 to 46 dB below the first, and no placement on the B/2 grid
       keeps every window ISI-free. Of the four 5 dB, L 8 cases that failed in
       release 1.0, two now pass. Window control no longer steps from a false
       first run at N 1,024 (small build), and the test no longer demands a
       FLAG_NOISI symbol at 5 dB, which the relative threshold mode does not
       give on this flat channel. At N 512 the decisions miss 3,511 of 27,456
       on the small build and 2,106 on the large, where the float chain on
       the same windows misses 3,255 and 1,829. The excess lies in frame 1.
       Its common-phase seed, -0.217 and -0.223 rad per symbol and within
       0.002 of the rate that the float chain tracks on the first data
       symbol, is dropped by the common-phase gate, which needs 6.8 σP and
       sees 3.6 and 5.3 σP. With the estimator's own seed decisions the float
       chain misses 3,553 and 2,131, as many as the design, so the design
       follows its gate. The gate's calibration set has common-phase steps up
       to 0.2 rad per symbol, while the carrier offset that acquisition
       leaves at 5 dB turns the phase by 0.22 rad per symbol here. A gate or
       a first-frame tracker that takes such a seed was not designed.
   * - Schedule far from the prefix after the lock step
     - A first estimate whose step exceeds N/32 + 8 + L + 2B is set aside once
       per lock and the next data symbol is read as a first region, so a first
       region read across a delay jump no longer steps the schedule off the
       prefix (``top/late_lock_step_recovered`` and
       ``top/late_lock_step_recovered_n4096``: the first region's step of about
       140 at N 2,048 and 208 at N 4,096 is set aside, and the retried steps of
       64 to 88 and 152 leave every decision right). What stays: a wrong first
       estimate whose step lies inside the bound, or a second first estimate
       that is wrong again, is taken. Once the schedule lies more than about 2B
       from the true prefix, no later region holds the prefix, every estimate
       is flagged without an ISI-free region, nothing moves the schedule back
       and the lock is kept, because the preamble checks still pass. A first
       estimate taken from one symbol at 5 dB is weak whatever rule is used
       (``win/first_genuine_run_late_max``, whose step of 60 lies inside the
       bound of 64). The model study reads the delay jump into the first region
       only, so a cause that persists into the second first region is not
       covered. In these top-level runs the lock preamble is timed up to 88
       samples early at N 2,048 and 154 at N 4,096, beyond the acquisition
       bounds of 72 and 136, which leaves 8 samples between the largest retried
       step and the step bound (96 and 160). A retried step beyond the bound is
       taken all the same. A normal region carries nothing that tells a lost
       schedule from the legal states that stay without an ISI-free region
       while every decision is right (L = B, or L 8 and B 8 with the prefix
       between two subblock positions). The recovery rules studied so far, a
       loss of lock on the preamble check position, a refined lock step and a
       loss of lock on widened regions, dropped legal locks behind strong late
       echoes or followed a dominant late echo (design review LS1 to LS8 and W1
       to W3), and none is built.
   * - Sample-clock drift without an ISI-free region (``top/noisi_schedule_drift``)
     - At L = B a channel with any echo leaves every estimate without an
       ISI-free region, so no decision moves the schedule, and the no-ISI
       target never lies past the scheduled prefix end L. A sample-clock
       offset then carries the true prefix away from the schedule. At N 256,
       L 8, B 8, K 16 and 400 ppm (0.11 samples per symbol), every window
       from symbol 5 of frame 5 on, counting the lock frame as frame 0 (90
       symbols in), starts 1 to 4 samples before the true prefix start, 30 of
       117 windows by frame 7. These figures were measured on the window
       testbench with injected estimates whose best subblock is the one on the
       B/2 grid that ends nearest the true prefix end, and not with the
       correlator (``make study-win-drift``). At the top level with paths at 0
       and 3, the second 8 dB down, and 16-QAM, the windows drift to +8 or -18
       samples from the body by frame 8, and 63 to 1,129 of 85,456 decisions
       after the first demodulated frame are wrong in all twelve realizations,
       with the lock kept (``make test-top``). Schedule moves of one sample
       once the held prefix end reaches B/4 kept 1 to 8 of 102 windows
       outside the prefix in 8 of 12 such draws of the window model and were
       not built (``make study-noisi-schedule``, design review W1 to W9).
       Moves from a prefix end read at the end of the run of near-maximal
       positions, with a guard against late echoes, still left windows in the
       echo's ISI in 1 of 20 model realizations, and carried legal schedules
       onto a dominant late echo and, at N 512, L = B = 32 and +400 ppm, past
       the body start. They were not built (design review WD2, WD3, WD5).
   * - Window one sample into an echo's ISI without an ISI-free region (``top/noisi_echo_new_n``, ``win/noisi_early_subblock_at_change``)
     - When an echo leaves an ISI-free run of only B/2 (L 32, B 8, echo at 28),
       the no-ISI target L + E - B/2 lies at the end of the echo's ISI with no
       margin on that side. An estimate whose best subblock ends early lowers
       the held prefix end E by one sample, and the window then starts one
       sample into the ISI. At a frame with a new N, L or B the preamble and
       its first four data symbols keep that offset until the first decision
       of the new epoch (offset 27 against 28 to 32 for e of -4 to -24,
       ``make test-win``). At the top level the error of the lock step adds to
       it, because the no-ISI state never moves the schedule. On the small
       build the schedule lies 2 samples early, 29 of the 39 windows after the
       change to N 512 start 5 to 7 samples before the body, and 3, 3 and 1
       of 33,280 decisions of frames 3 to 5 are wrong (``make test-top``).
       On the large build the schedule is exact, and two windows start one
       sample into the ISI with no wrong decision. At N 512, D 6 and K 3 with
       the echo 6 dB down and a change to N 1,024 at frame 3, 10 to 16 of the
       16 windows from the second demodulated frame start up to 13 samples
       before the body in every small-build realization and up to 22 in five
       of six large-build ones, and 5 to 1,566 of 58,240 decisions are wrong
       in seven of the twelve (``top/noisi_schedule_echo``). The B/2 grid of
       the correlator's positions cannot place a window inside an ISI-free
       run of B/2, so a mend needs finer positions in no-ISI regions (design
       review W4). Reading the prefix end at the end of the run of
       near-maximal positions, with a B/4 step when the run goes on past the
       maximum, still left windows outside in 9 of 20 model realizations of
       this case and followed dominant late echoes, and was not built (design
       review WD1, WD3).
   * - No ISI-end estimate below about 0 dB
     - In the relative mode a preamble coefficient below 1/4 marks every region
       as without an ISI-free position, and the schedule then keeps the error of
       its lock step, which is taken from the timing maximum.
   * - First windows after lock past the prefix end
     - Until the first tracking decision the window target is limited to the
       later of L - B and the guard point. With a measured ISI-free run shorter
       than 3B/2 the guard is kept, and a first estimate late by more than L - g
       still puts these windows past the prefix end (L 8, B 8, flat channel:
       offset 4). A first estimate late by more than B lies outside what the limit
       covers.
   * - Late noise maximum at the first estimate (``win/first_genuine_run_late_max``)
     - The best subblock stands in for the run of a first region whenever the
       timing maximum lies at or past the run's prefix end. At B 8 the first
       region is scored from one symbol, and a lone data position can score as
       high as the ISI-free subblock. A genuine run is then dropped for a noise
       maximum, and the schedule is stepped late into the next symbol, where
       no later region holds the prefix. The test drives such an estimate at
       N 1,024, L 8 and B 8 (run at -40, maximum at +60) and gets a step 100
       samples late (``make test-win``). With the bit-exact correlator model
       over 600 realizations at N 1,024, L 8, B 8 and 5 dB on a flat channel
       with one antenna, the rule fires on 44 of 386 first estimates with a run.
       It turns 10 of them (2.6 %) from a right step into one 15 to 100
       samples late and repairs 26 (6.7 %). These figures were run outside
       the make targets. At N 256, L 8 the shares are 2.1 % and 3.0 %. The
       step bound of N/32 + 8 + L + 2B does not reach this test, whose step of
       60 lies inside the bound of 64.
   * - Delay spread of the combined testbench
     - ``sbcwin/window_and_spread_figures`` reports the delay spread taken
       from the report stream in range for 94.9 % of 256 symbols, below the
       95 % target, and asserts only the window target (``make test-sbcwin``).
       The target is measured by ``sbc/target_figures``, which is listed.
   * - Window margin at L 8 and 5 dB
     - In the relative mode the first region at N 256, L 8 and 5 dB can still
       give a prefix end one half-subblock late, which leaves window offsets of
       -3 to 0 samples from the body against -4 in the absolute mode
       (``top/acquisition_from_search``).
   * - Extra skipped frames at lock
     - Demodulation starts only at a preamble that is windowed with the lock step
       complete, so every lock with K = 1 skips two frames (``FRAME_SKIP`` 2). One
       more frame is skipped when a preamble's step part is deferred, when a step
       is split beyond STEP_MAX, when the preamble is skipped to keep the
       correlation order, or when it cannot keep the window spacing.
   * - Report deadline at REPORT_LEAD not reached
     - ``top/step_wait_report_lead`` has the first estimate arrive just ahead
       of the deadline. With legal configurations it arrives at least 208 - c
       groups before the preamble's prefix start (c the correlator latency,
       far below the 120 groups that would be needed), so the deadline itself
       is a safety net that no test reaches, and whether the report or the
       issue takes the step part is not observed from outside.
   * - Rate seeds dropped in weak configurations
     - The seed gate takes a seed only when it is significant against the noise
       that the preamble's S/N and the pair power predict or precise in
       absolute terms. The drift's own interference and the channel's fades
       set that noise, so at N 256 from 10 to 20 dB, and at N 1,024 with one
       antenna or D 24 up to 20 dB, many drifting seeds are still dropped and
       the first frame converges from zero rates (507 of 2,640 cells from
       10 dB up take less than a tenth of their good seeds, ``make
       study-seed``). The pair term takes the noise of z as equal at every
       point, which overstates the noise on channels with fades. One cell of
       the check set (N 256, D 6, four antennas, 30 dB, d 1, no drift, flat
       channel) has 2 % of its seeds taken with an error above the criterion
       against the 1 % allowed. Where the lag buffer holds the seed lag below
       3N/8 (large build N 4,096 with D 6 or 12 and N 2,048 with D 6, small
       build N 2,048 with D 6 or 12 and N 1,024 with D 6), and at d of 2 and
       4 with lags of 3N/16 and 3N/32, the pairs still chain and the gate
       overstates their noise: one antenna at N 4,096, D 6 and 10 dB on a
       short channel takes 53 % of its seeds, two antennas at N 1,024, D 6
       and 10 dB on the small build 67 % (``make study-seed-lag``). The
       common-phase gate has a floor and constants of its own and takes
       114,801 of the 739,200 seeds of its check set, 26 of them bad, with no
       cell beyond the criterion. Its noise model leaves out the noise that
       e carries into the angle through the channel's power centroid, and in
       the model test ``test_phase_seed_worse_than_none`` (N 1,024, D 6, four
       antennas, 20 dB, no drift) 3 of 98 taken common-phase seeds have an
       error above the criterion against the 1 % allowed (``make
       test-model``).
   * - Weak subcarriers under a clock offset at 20 dB (``top/slope_seed_offsets``)
     - The slope seed is taken in every realization of the N 512 offset cases,
       and every decision after the first demodulated frame is right at L 80,
       D 24 and 29 dB. At 20 dB some are not. On the large build realization
       5103 misses 5 of 23,928 decisions in frames 2 and 4, on subcarriers
       134 to 197, where this channel's combined SNR is lowest (20.6 dB from
       noise alone) and the interference of the drift within the symbol
       lowers it to about 18 dB. The D 6 case of the small build (two
       antennas, paths within 16 samples) misses 2, 3 and 42 of 16,656. The
       float chain on the same windows, started at the true rates, misses 4,
       and 3, 2 and 45, so the seed is not the cause. Without the clock offset
       the large-build run misses none, and the D 6 runs miss 4 and 26 in
       channel fades in two of the three realizations (``make test-top``).
   * - Cold-start convergence under clock drift
     - Both rates are seeded from a tracking-only window of a frame that is not
       demodulated. No such window exists when the first region is data symbol
       K - 1 and L is at most N/16 + 2B. The second-order trackers then start from
       zero rates and take about 13 symbols to settle, with band-edge EVM at
       N 4,096 near -20 dB meanwhile.
   * - DC removal settling
     - At the programmed gear the DC-removal shift is k + log2 N - 8, so the
       time constant is 2^k groups times N/256, 64 FFT lengths at every N with
       the reset value. At N 4,096 a DC
       step takes about 12.6 ms to settle to 1 %, 16 times longer than with the
       earlier fixed shift. After a step in lock the window removal gives
       time constants of 15,888 and 15,890 groups at N 256 on the small build
       and 15,885 and 15,925 on the large (``top/dc_offset_per_antenna``,
       ``top/dc_step_in_lock``) against 16,383, and 1 % settling after 74,020
       to 74,882 groups against 75,449 (``make test-top``). A step inside a
       window is measured in part, which shortens the fit by about 3 %.
   * - DC removal in lock at low SNR and after a change of N
     - In lock the DC removal holds the search estimate until the first
       window placed from the lock step, and at 5 dB with a carrier offset of
       0.9 subcarrier it adds up to 3 dB over the channel noise on the
       subcarrier next to DC in the first demodulated frame and up to 0 dB in
       the second (``make study-dc``). Once settled it lies 6 to 8 dB under
       the noise there, against 13 to 14 dB for the per-sample gear, because
       above 0.625 subcarrier only preambles are measured. A change of N in
       lock that leaves the offset at 4 subcarriers or more, or within 1/16
       of a non-zero integer, gives windows that are not measured, so a
       change of the input DC is then not followed until the lock ends. With
       a residual CFO of 0.05 subcarrier at -0.9 the study loses up to 36
       1024-QAM decisions next to DC at N 4,096. With DC_SHIFT below 12 the
       removal keeps its per-sample gear-up in lock, which follows part of
       the signal next to DC (input stage specification, Carrier Offset).
   * - Preamble check confirmed by a DC constant on a silent input
     - A constant on the TD bus has a half-symbol correlation of 1, and the
       preamble check in lock has no level below which it refuses a run. With
       DC_SHIFT below 12 in lock the per-sample estimate leaves a constant of a
       few LSB on a silent input (up to 5 LSB on the TD bus), and such a check
       was seen to confirm a preamble slot after the signal had ended in
       ``top/throughput_output_drop`` (large build) before the window removal
       was built. With DC_SHIFT 12 or more the window removal leaves 0 there
       and the check fails, as it must. The case with DC_SHIFT below 12 was not
       run again, and loss of power (LOP) then remains the only exit from a
       lock on a silent input.
   * - DC pulses near the noise level while searching below 0x3333
     - The register description states the protection against a lock on a
       settling offset for ACQ_THRESH from 0x22A6 (Ta 0.1353) up. The
       acquisition's DC run test keeps no run of the target case (13 pulses of
       5 % of full scale in 300 LSB rms, N 256 and 512, 2 and 4 antennas,
       1,032 runs at 0x2400) and none of 10,466 runs of pulses, steps, rises,
       ramps and double steps from 0x22A6 to 0x8000 on the measuring draws
       (``make study-dc-ratio``). Pulses of 1 to 2 % of full scale in 300 to
       600 LSB rms, about the noise rms per antenna, still leave a run whose
       ratio lies below 3/16, where preamble ratios reach 0.232, so no level
       separates them. On fresh draws (``make study-dc-ratio-cases``) 1 of 15
       runs was kept at 0x22A6 and 1 of 12 at 0x2400 with two antennas at
       N 256, 1 of 92 at 0x22A6 on one antenna at N 512, and 1 of 6 to 7 for
       pulses N/4 wide on one antenna at N 256. The choosing draws kept one
       such run at 0x2400 and 0x2666. A noise burst shorter than the plateau
       length can also be lengthened into a reportable run by the residual
       just after a pulse, 3 runs in 10 draws of 5 % pulses on one antenna at
       N 256 and 0x22A6, and the test keeps them. None of these cases gave a
       kept run at 0x3333 or above.
   * - False alarms of the threshold test on noise at N 256 (``top/dc_pulses_in_search_low_thresh`` on the small build)
     - Noise alone passes the threshold test for a reportable run at N 256 with
       one or two antennas below ACQ_THRESH 0x3333, and no DC test can reject
       such a run. In 20 draws of 45N groups of 300 LSB rms per antenna
       (``make study-dc-ratio-cases``) one antenna gave 277, 259, 137 and 11
       runs at 0x22A6, 0x2400, 0x2666 and 0x3333, and two antennas gave 24,
       19, 10 and 0. Four antennas and N 512 gave none. The noise of
       ``top/dc_pulses_in_search_low_thresh`` at N 256 holds such a run near
       group 7,500 at 0x2400 and 0x22A6, and the receiver locks on it with or
       without the pulses. The specification gives no false-alarm figure.
   * - DC pulses during a lock on noise (``top/dc_pulses_noise_twin`` on the small build)
     - The preamble check while tracking ignores the DC run test, so DC
       pulses that arrive during a lock on noise can confirm its checks. At
       N 256 with two antennas the noise of the pulse test locks at ACQ_THRESH
       0x2400 and 0x22A6 with and without its pulses, and with the pulses the
       lock delivers 6 symbols against 4, 2 of them at other times at 0x2400
       and none within N/32 + 8 groups of the twin's at 0x22A6 (``make
       test-top``). N 512 and the large build give no lock.
   * - Run with a zero correlation at ACQ_THRESH 0 (``acq/dc_run_test_arithmetic``)
     - At ACQ_THRESH 0 a burst of DC alone in silence, exactly N/2 groups
       long, leaves P zero in every group of its run, and the specification
       and the model report that run. The RTL gives no ``acq_found`` for it
       at any N (``make test-acq``), also with the result of the DC run test
       ignored in a copy of the RTL, so the run test is not the cause. The
       cause was not traced. Such a run cannot arise at a threshold above 0.
   * - DC protection needs Ta above 0.1353
     - With ACQ_THRESH below the search gear's ceiling e^-2 = 0.1353 a
       settling step can hold a run above the threshold again, as in release
       1.0. The register accepts such values.
   * - Preambles rejected by the DC run test
     - The sample sums add over the antennas, so a transmitter carrier that
       reaches every antenna raises them. With a carrier 20 to 6 dB below the
       signal the test rejected 19 of 960 preambles at 0x22A6 and 0x4000 and
       17 at 0x8000. A DC step of 0.5 to 16 signal rms up to 2N groups before
       a preamble rejected 46, 35 and 17 of 144 at the same thresholds, and
       after a DC step of 8 to 32 signal rms in lock the first preamble after
       the restart was rejected in about a quarter to two fifths of 64 relocks
       (acquisition specification, DC Run Test, ``make study-dc-ratio``). The
       receiver then locks one frame later. No preamble on coherent antennas
       was rejected. The lead of a DC step at which preambles are lost was not
       measured by step size.
   * - Noiseless coarse CFO through the search gear
     - The acquisition's figures were measured at its input. Through the
       search gear the noiseless angle of P on the plateau errs by up to
       0.0024 subcarrier at N 256, 0.0012 at N 512, 0.0009 at N 1,024 and
       0.00016 at N 4,096 (``make study-dc``), against 0.0005 at the input.
       The timing bound and the 5 dB figures hold through the search gear's
       arithmetic with offsets of 3 to 5 % of full scale and the hold from
       reset (``acq/sweep_through_search_gear``, ``make test-acq``). The worst
       position errors on the large build are 8, 7, 19, 11 and 34 groups at
       N 256 to 4,096 against bounds of 16 to 136, and the worst coarse CFO
       error 0.0168 subcarrier (small build, N 512) against 0.05.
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
   * - Coarse CFO with one stream at 5 dB
     - The bound of 0.05 subcarrier holds for two or more streams. With one
       stream at N 256 and 5 dB about 0.4 % of the errors exceed it at L 8
       and about 0.5 % at L 64, with the run sum as with the reference group.
       The unit test runs two and four streams only.
   * - Coarse CFO on noiseless channels near a delay spread of L
     - Groups whose reduced pairs are equal tie, and the earliest wins. With
       paths up to L - 1 at N 256 the reference group can hold a trace of the
       echo, 3·10^-4 subcarrier against the bound of 5·10^-4 in the model over
       32,000 preambles. The unit test saw at most 3·10^-5.
   * - Acquisition threshold at reset
     - ``ACQ_THRESH`` resets to 0x4000, Ta = 0.25, while the timing error bound
       and the CFO bounds of the acquisition specification were measured by the
       unit test at Ta = 0.5. The top-level tests run at the reset value.
   * - Hold uncertainty 20 ps
     - Hold uses a smaller uncertainty than setup because jitter does not act
       on a hold check. With 50 ps the hold repair of ``vz_report`` ran out of
       buffers.
   * - Layout of the large build not run
     - ``make pnr`` takes the small build unit by unit. The large build is
       synthesized and timed whole (``make synth``) but not laid out.
   * - Channel estimate next to subcarrier 0 on dispersive channels (``chest/cubic_stencils_every_g`` on the large build)
     - Interpolation removes only the mean-delay slope. The stencils of the
       items within G of subcarrier 0 reach across the missing value at 0,
       and their error bound is about seven times that of an inner span. With
       the noiseless 3-sample echo of the test at D 24 the worst estimate
       there is -44.2 dB of \|H\| on the small build and -39.97 dB on the
       large (antenna 1 in a fade at k = 1), against the test's limit of
       -40 dB and -49.1 to -51.4 dB elsewhere (``make test-chest``). Four
       taps cannot do better there, because any 4-point rule exact for
       cubics over those grid points is this one.
   * - Output buffer does not repair a symbol without EOS
     - A symbol whose end never arrives is flagged by an assertion only. The
       units in front of the buffer always close a symbol.
   * - Top-level selection runs under Verilator
     - The event simulator runs the top-level selection about five times
       slower than Verilator, past the time budget of a landing. Unit tests
       run on both.
   * - Hold margins below 10 ps
     - Six units end between +7.8 ps (vz_acq) and +9.5 ps of hold slack at
       the fast corner (``make pnr``, ``make pnr-unit``), below the 10 ps
       margin that hold repair aims at. Every hold check passes. vz_chest is
       repaired with a margin of 20 ps, because with 10 ps a path into a RAM
       macro's write data missed by 2.3 ps after routing. An input minimum delay of 52 ps
       against about 300 ps of clock insertion makes hold repair pad every path from
       an input, and in vz_sbc these buffers had put a path from ``in_td_time`` 2.2
       ps past the clock until the region start test was registered.
   * - Cost of the antenna measures
     - The per-antenna sums, threshold tests, runs and best groups of
       acquisition more than double vz_acq, from 30,429 to 64,527 cells in the
       small build's layout, and its setup slack at WC falls from +120.8 to
       +32.2 ps (``make pnr-unit UNIT=vz_acq``). The large build's
       acquisition was synthesized only (64,537 cells).
   * - Noisy data symbols corrupt the rest of their frame (``top/noisy_data_symbols_same_frame``)
     - A data symbol writes its pilots through the time filter while it
       streams, before the usable-symbol decision of its statistics. With
       9,000 LSB rms added to data symbols 3 and 4 of a frame (N 256, D 12,
       16-QAM, K 6), two grid phases hold about half that noise, and symbols 5
       and 6 of the same frame are decided wrong (release 301 and 281 of 768).
       From the next preamble on every symbol is right. A two-slot estimate RAM
       whose data-symbol write is committed only when the pilots' noise lies
       within a level of the last preamble's (``make study-commit``) was
       reviewed and not built, because its test shut itself on a rise of one
       antenna's noise, refused every symbol under a drift not yet learned,
       and left the trackers' rates to learn from refused symbols (design
       review PC1 to PC9).
   * - Lock on data symbols after a missed preamble (``top/reports_relock_ready``)
     - At Ta 0.25 the pilots of the receiver's own data symbols, which repeat
       at lag N/2, can hold the threshold for a reportable run. In one of four
       realizations at N 256, L 32, D 12, 16-QAM and two antennas, noiseless,
       the search after a preamble sent as zeros finds a 31-group run on data
       symbols 14 and 15 (|P|/R up to 0.297, reference coefficient 0.083)
       674 samples before the next preamble and locks there. Every estimate
       of that lock then has no ISI-free region, the next preamble check is
       missed and the receiver locks again one frame later, on both builds
       (``make test-top``). A run is reported on Ta alone. A peak level on
       the run's reference group above Ta would reject this run (data runs
       reached 0.297 and 0.298, preambles at 5 dB went down to 0.387 in a
       float model of 40 draws), but such a level was not designed or
       calibrated.
   * - Search on the sums over all antennas beside much noisier antennas
     - Every search decision is made on the sums over all antennas, because
       searches on weighted or per-antenna sums raised runs on noise at low
       thresholds (design review SW1). Beside a best antenna at 6 to 10 dB
       per subcarrier with the other antennas 20 dB noisier, these sums find
       no preamble in runs of the closed-loop model where the best antenna
       alone locks (``make study-weights-release``), and the antenna
       measures, which act only on a reported run, cannot help there. With
       a 24 dB antenna beside a 4 dB one the sums find every preamble.
   * - Combining a much noisier antenna by its estimated channel
     - With the front end equal to that of the strong antenna alone (same
       windows, position and coarse CFO, NCO within 10^-5 subcarrier), the
       combined SNR of the listed case of a 24 dB and a 4 dB antenna lay
       0.02 dB below the strong antenna alone in 1 of 40 held-out
       realizations on each build, and 0 to 0.10 dB above it in the others
       (``make study-antenna-weights``, H1). The expected gain of the 4 dB
       antenna is 0.04 dB, and its channel estimate carries about a tenth of
       its power as error, which the maximum-ratio weights 2^g/σ² do not
       take into account. Forcing the antenna out of the tracker sums
       changed the draw by 0.01 dB, so the loss lies in the combiner.
   * - Lead antenna fading between two preamble checks
     - The shift vector is formed at each confirmed check. Far antennas keep
       the weight 2^-10 in the correlator, so after a fade of the lead their
       terms carry the estimates, but until the next confirmed check the
       relative threshold keeps the reference of the lead, which a weaker
       antenna may not reach. The fading case of ``make
       study-antenna-weights`` (F1: the 30 dB lead falls silent at symbol 5 of
       a K 32 frame beside a 15 dB antenna, 400 ppm) stayed within 0.25 dB of
       the sums over all antennas in 24 of 24 draws. Longer frames were not
       run.
   * - Weak antennas below the visibility bound
     - An antenna whose best coefficient a/b lies below 32/N, about -3 dB of
       S/N per sample at N 256, counts as without signal and is far. Beside
       a best antenna near 6 dB such an antenna adds at most a few tenths of
       a dB, which the weights then forgo.
   * - Tone on an antenna without signal in a check
     - A tone or another periodic signal on an antenna without preamble
       passes that antenna's own test with a coefficient near 1 and can make
       it the lead of a check. Only a DC residual is tested. No test drives
       such a case.
   * - First demodulated frame with a much weaker second antenna
     - In runs of the closed-loop model of the input stage, acquisition,
       correlator and window control with the bit-exact chain behind it, a
       second antenna whose channel is 10 dB weaker than the first failed the
       first demodulated frame (worst -20.65 dB), also with every front-end
       estimate taken from the strong antenna alone. The FFT's block exponent
       is shared over the antennas and rose from 1 or 2 to 4 there. The runs
       were made outside the make targets, and the case was neither
       reproduced nor run at the top level. In the draws of ``make
       study-combining-loss`` an exponent per antenna changed the combined
       SNR by at most 0.7 dB.
   * - DFT-domain interpolation of release 1.1 not complete
     - The specification (DFT-Domain Interpolation, Transform Engine), the
       transform engine with its testbench (``make test-chest_engine``), the
       bit-exact model of the estimate sets, read path and control, the float
       chain and the study of the reset values (``make study-dft``) are in
       place. The set path (capture, fill, window, forward passes, estimate
       RAM) is in the RTL but not yet instantiated, and is checked by lint and
       synthesis lint only (``make lint``, ``make elab``). The snapshot
       schedule, the read path, the registers, the descriptor fields, the DFT
       flag and the wiring into the estimator are not built, so the DFT mode
       cannot be selected and ID.REV stays 0x10. DR28 (the slope reference of
       a set read across a preamble) is not fixed in the specification. The
       float chain meets the benefit targets on the target seeds
       (``make study-dft``: 4.7, 1.7 and 10.5 dB against 2, 0 and 6 dB); the
       design's figures are not measured.
   * - Last engine stage of the small build is a butterfly of its own
     - In the small build the transform engine's last stage is
       ``vz_chest_engine_pair``, a butterfly held in registers, and not the
       FFT's stage module, because a one-group delay of two antennas is
       shorter than that module's three-cycle feedback. Every other stage,
       the twiddles and the delays are the FFT's own modules.
   * - Gate-level one-frame run on the event simulator not finished
     - The one-frame test passes on the synthesized small build of the release
       under Verilator (``make gate-top-frame``), which is two-state and reads
       the cells through their Liberty functions. On the event simulator with
       the platform's cell models, from unknown state, the run of the release
       netlist (``make gate-top-event GATE_TOP_EVENT_PS=170000000``) was
       stopped after 81 minutes on a shared machine. Its last captured
       transfer was a report beat in cycle 11,083 of 59,472, no soft-bit beat
       had been delivered, and no unknown control output had been flagged.
       An earlier netlist reached cycle 34,560 in 75 minutes with every
       control output known.
   * - Two recovery tests reach their case through fixed cycle phases
     - ``top/lock_loss_at_issue`` clears RX_ENABLE 32 cycles (large build) or
       1,111 cycles (small build) after the first soft-bit TLAST, and
       ``top/srst_after_lock_read`` writes SOFT_RESET 23 to 25 cycles after the
       LOCK_ACQ event. Both phases were measured on release 1.0, where they put
       a symbol issue in the cycle of the fall of the lock, and the write
       between the lock's first region and the reset. A later change of
       pipeline latency can move the case out of reach while the tests still
       pass, and nothing at the top-level ports shows whether it was reached.
   * - Combiner descriptor case reached on the large build only
     - ``top/combiner_desc_at_cfg_change`` fails on release 1.0 on the large
       build only (``vz_mrc_sva`` a_data_only). On the small build the same
       frames pass on release 1.0, so there the test checks the configuration
       changes without reaching the fault. The combiner's own case is reached
       on both builds by the unit test ``mrc/symbols_back_to_back``.
