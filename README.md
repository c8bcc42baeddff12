# Vicenza-OFDMRX

Release 1.0. Vicenza-OFDMRX is an OFDM inner receiver for a fixed-wireless baseband ASIC.
It takes time-domain samples from up to four antennas and delivers 6-bit
max-log soft bits on one AXI4-Stream port and a per-symbol report (timing,
delay spread, CFO, SNR) on a second. It measures each link's delay spread by
cyclic-prefix subblock correlation and follows changes of prefix, FFT size,
pilot spacing and modulation at a frame boundary without losing lock. The RTL
is Verilog-2005 for one 384 MHz clock on ASAP7.

## Block diagram

```
 adc_valid/i/q                                               sb_* (AXI4-Stream soft bits)
     |                                                          ^
     v                                                          |
 vz_input --TD bus--+--> vz_sbc (delay line, subblock banks) -+ |
 (align, DC, power, |      | taps N/2, N                      | |
  clip, NCO)        |      v                                  | |
                    |    vz_acq --found/check--> vz_seq       | |
                    |                              |          | |
                    +--> vz_win <--estimates-------+----------+ |
                          | windows + descriptors               |
                          v                                     |
                        vz_fft --FD bus--> vz_chest --> vz_mrc --> vz_demap --> vz_obuf
                                              | SNR                          
                                              +-------> vz_report ----------> rp_* (reports)
 apb_* <--> vz_regs, vz_stats, vz_irq --> irq
```

## Features

- Large build (four antennas, N up to 4,096) and small build (two antennas,
  N up to 2,048) from one RTL, selected by `NUM_ANT` and `LOG2_NMAX`.
- Run-time FFT sizes 256 to 4,096, prefix L from B to N/4 in steps of 8,
  subblock B of 8, 16 or 32, pilot spacing 6, 12 or 24, QPSK to 1024-QAM.
- DC removal per antenna with a short search gear while unlocked, and in
  lock a measurement of the residual over each FFT window that corrects the
  estimate once per window (a per-sample gear-up for shifts below 12), and
  an acquisition hold while the estimate settles after reset, a soft reset,
  an N change, a shift write or an antenna change.
- Preamble acquisition with plateau midpoint timing and coarse CFO taken from
  the group of the largest plateau coefficient, or from the run sum of P
  below an SNR of about 9 dB.
- Subblock correlation with two banks offset by B/2, moving average over 1 to
  16 symbols, threshold and maximum without division or square root, and
  fractional CFO from the ISI-free subblocks.
- Window placement inside the ISI-free region with a programmable backoff and
  one-sample schedule moves.
- Radix-2² single-path delay feedback FFT, antenna-interleaved, with block
  floating point and natural-order output at constant latency.
- Staggered-pilot channel estimation with time and frequency interpolation,
  common-phase and timing-slope tracking and noise-variance estimation. The
  tracking rates are seeded at lock over the supported sampling-clock offset
  (400 ppm, at most half a sample per symbol) by gates on the significance and
  precision of each seed against the preamble's S/N, and they restart after a
  break in the symbol sequence.
- Maximum-ratio combining with post-combining SINR and SINR-scaled LLRs.
- Symbol-granular output buffer that drops whole symbols with a flag.
- Configuration applied at a named frame with a tag carried through every unit.
- APB4 registers with shadow configuration, statistics and one interrupt.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | design sources, include files, file lists `vz_ofdmrx_large.f` and `vz_ofdmrx_small.f` |
| `rtl/macros/` | simulation models of the ASAP7 RAM macros used by the RAM wrappers |
| `dv/` | reference model, unit and top-level testbenches, bound checkers, mutant table |
| `formal/` | SymbiYosys proofs |
| `doc/` | specification, interface, design review and verification plan |
| `syn/`, `pnr/` | constraints and layout configuration |
| `sw/` | register header |
| `tools/` | commands of the simulator, synthesis, layout and equivalence tools, with versions |

## Memories

The RAMs above 4,096 bits are tiled from ASAP7 RAM macros by the wrappers in
`rtl/common/`. The table gives each RAM as entries by bits.

| RAM | Large build | Small build |
|---|---|---|
| delay line (`vz_sbc`) | 4,096 × 128 | 2,048 × 64 |
| correlator history (`vz_sbc`) | 4,208 × 69 | 2,160 × 69 |
| correlator running sums (`vz_sbc`) | 263 × 176 | 135 × 176 |
| FFT stage delays (`vz_fft`) | 2,048 to 32 × 153, seven lines | 1,024 to 64 × 79, five lines |
| FFT reorder (`vz_fft`) | 8,192 × 144 | 4,096 × 72 |
| channel estimates (`vz_chest`) | 2,048 × 128 | 1,024 × 64 |
| output buffer (`vz_obuf`) | 1,859 × 174 | 1,062 × 174 |
| report early halves (`vz_report`) | 33 × 161 | flip-flops |
| total of all RAMs and FIFOs | 3.28 Mbit | 1.02 Mbit |

## Measured results

Each figure was measured by the make target named beside it. Top-level tests
run under Verilator. The correlator figures are at the default programming,
the relative threshold mode with T² 0.94.

| Requirement | Target | Measured | Target run |
|---|---|---|---|
| Window in the ISI-free region (N 1,024, L 256, B 16, 15-path channel, 15 dB, 256 symbols) | ≥ 99 % | 100 % | `make test-sbc` (`target_figures`), `make test-sbcwin` (`window_and_spread_figures`) |
| Delay spread in [reference, reference + B] after four-symbol averaging | ≥ 95 % | 93.3 % (missed); 85.7 % mean over the 100 study realizations | `make test-sbc` (`target_figures`), `make study-sbc` |
| Worked case of the reference paper (delay spread 128) | ISI region of 8 subblocks | 8 subblocks (ISI end 132 to 136 at 15 and 30 dB) | `make test-sbc` (`worked_case_default_15db`, `worked_case_default_30db`) |
| Delay spread at 30 dB on dispersive channels | never below the reference | none below (96 to 102 against 88 with an echo at 87; none below 37 on the 15-path channel) | `make test-top` (`delay_spread_high_snr`, `delay_spread_shares`) |
| Combined-constellation EVM, noiseless static channel, N 256 | ≤ -42 dB | -56.8 dB small, -55.3 dB large | `make test-top` (`evm_n256`) |
| Combined-constellation EVM, noiseless static channel, N 4,096 | ≤ -42 dB | -48.4 dB (large build, which alone takes N 4,096) | `make test-top` (`evm_n4096`) |
| Noiseless 1024-QAM on a two-path channel | no wrong decision | none at N 256 on both builds and at N 4,096 on the large build (127,580 decisions) | `make test-top` (`qam1024_two_path_backoff`) |
| Reconfiguration at N 256 with random changes at frame boundaries | no symbol lost, duplicated or mislabelled, lock kept through prefix-only changes | 40 frames on both builds, all five modulations: no symbol lost, duplicated or mislabelled, lock kept, no wrong decision on the noiseless channel | `make test-top` (`reconfiguration_run`) |
| Named-frame changes of N, L, B, D and modulation, each committed two frames ahead (N 256 to 512, L 8 to 88, B 8 and 32) | every decision right, lock kept | every window between the prefix start and the body start and every decision right on both builds | `make test-top` (`reconfiguration_run_decisions`) |
| Per-symbol reports with the report port always ready, across losses of lock and CTRL restarts | every report delivered, in order, none dropped | every report delivered and RP_DROP 0 on both builds (four relock realizations, five CTRL restarts) | `make test-top` (`reports_relock_ready`, `reports_ctrl_toggle_ready`) |
| Maximum-ratio combining with a 24 dB antenna beside a 4 dB one through 20 dB more noise (N 256, L 32, 64-QAM, K 6; seven realizations, and six more at a carrier offset of 0.2 subcarrier) | combined SNR at least that of the strong antenna alone | 0.01 to 0.13 dB above it in all 13 realizations on both builds, over the first two demodulated frames and the two after the first | `make test-top` (`combining_noisy_antenna`, `combining_cfo_noisy_antenna`) |
| Full-rate input with decoder stalls up to 2,048 cycles | no overflow, no drop | no overflow and no drop at N 256 and at the largest N of each build (L 8, D 24, 1024-QAM, a stall across every symbol boundary); no wrong decision at N 256, N 2,048 (small, 95,680 decisions) and N 4,096 (large, 191,360) | `make test-top` (`throughput_decoder_stalls`) |
| Lock step, window spacing and preamble placement after lock | every frame windowed whole or counted as skipped, preambles ahead of their regions | passes at N 256 to 4,096, K 1 to 3, steps up to the acquisition bound, N changes at the next preamble | `make test-top` (parts `lockstep`, `newn`, `spacing`, `shortn`, `seed`) |
| Acquisition at 5 dB, N 1,024, L 256 | every window in the ISI-free region | passes on both builds | `make test-top` (`acquisition_isi_free_5db`) |
| Coarse CFO, noiseless, one path or every path delay below L, every N | ≤ 0.0005 subcarrier | at most 0.00003 on both builds | `make test-acq` (`coarse_cfo_noiseless`) |
| Coarse CFO in AWGN, 5 to 30 dB, two or four streams | ≤ 0.05 subcarrier | at most 0.0144 (N 512) | `make test-acq` (`search_sweep`) |
| Sampling-clock offset of 400 ppm at N 256 from lock (L 64, B 8, QPSK, K 16, four realizations per build) | EVM after a schedule move within 3 dB of the median | missed on 1 of 8: -22.6 against -26.1 dB (small, realization 84), the other seven within it, no sliced value wrong | `make test-top` (`drift_schedule_moves`) |
| Sampling-clock offset at N 512 with carrier and DC offsets (-282 ppm at 20 dB with four antennas, +205 and +206 ppm at 29 and 20 dB with two) | no wrong decision after the first demodulated frame | slope seed taken in all nine realizations; none wrong at 29 dB; at 20 dB 5 of 23,928 (large) and 2, 3 and 42 of 16,656 (small, D 6) wrong on the channels' weakest subcarriers, where the float chain at the true rates misses 4 and 3, 2 and 45 (missed, listed) | `make test-top` (`slope_seed_offsets`) |
| 5 ppm at N 4,096, 1024-QAM, from the first demodulated frame | first frame within the float chain's count plus 0.5 %, none wrong after it | frame 2 exact, 2 wrong in frame 3 on subcarriers -1656 and -1603 at the band edge (float chain on the same windows 1), frame 1 within its bound, none next to DC (missed, listed) | `make test-top` (`drift_converged_from_lock`) |
| DC offset of 3 to 5 % of full scale per antenna from reset, and a 5 % step on one antenna while searching or locked | no false lock and no lost lock, settling after a step in lock as specified, decisions within the float chain's count | one lock and no loss on both builds in all three tests; time constants after the step in lock 15,888 and 15,890 groups (small) and 15,885 and 15,925 (large) against 16,383; small build 15 and 31 wrong against the float chain's 15 and 26 (before the step and after settling) with offsets and 15 and 25 against 15 and 25 without, large build none wrong | `make test-top` (`dc_offset_per_antenna`, `dc_step_in_search`, `dc_step_in_lock`) |
| Timing at 384 MHz, small build unit by unit after layout | no negative slack at WC and BC | all fourteen units laid out on the current RTL: worst setup +32.2 ps (vz_acq), worst hold +7.8 ps (vz_acq), no router violation, every unit proved equal to its RTL; paths between units are not covered (see below) | `make pnr` |
| Full large build, synthesis estimate | no negative slack | +85 ps, 395,036 cells (the whole small build +27 ps, 379,242 cells, `make synth-small`) | `make synth` |
| Line and branch coverage of the RTL, unit testbenches and top-level selection | ≥ 90 % | 91.5 % lines, 96.7 % branches, 39 of 39 cover points hit | `make test`, then `make coverage` |
| Synthesized small build from unknown state through reset | every control output known | passes on the netlist of the current RTL | `make gate-top-reset` |
| Synthesized small build, one frame at N 256 | top-level test passes | passes under Verilator on the netlist of the current RTL; on the event simulator from X the release netlist was stopped after 81 minutes, its last captured transfer in cycle 11,083, with no unknown control output flagged, and the later netlists were not run there | `make gate-top-frame`, `make gate-top-event` |

The acquisition hold of the DC removal lasts 2N groups after reset. The
table gives the delay it adds to the first preamble found from reset, measured
on a noiseless input by `make test-acq` (`dc_hold_acquisition_time`, large
build; the small build differs by at most one group). It is less than 2N,
because without the hold a preamble starting at reset is already found.

| N | First preamble found, without and with the hold | Added delay |
|---|---|---|
| 256 | group 361, group 806 | 445 groups (4.6 µs) |
| 512 | group 708, group 1,602 | 894 groups (9.3 µs) |
| 1,024 | group 1,393, group 3,192 | 1,799 groups (18.7 µs) |
| 2,048 | group 2,792, group 6,385 | 3,593 groups (37.4 µs) |
| 4,096 | group 5,640, group 12,841 | 7,201 groups (75.0 µs) |

`make test-top-long` runs the acquisition test from search at every N of
each build, L of 8 and N/4, at 5, 15 and 30 dB. It was run on the RTL with
the DC gear-up and the first-estimate rule of window control, before clipped
samples were taken out of the DC removal, which no case of this test clips.
It simulated 9.5 ms in 1,232 s on the small build and 17.8 ms in 1,785 s on
the large, with other jobs on the machine. The table gives each case's
outcome at 5, 15 and 30 dB. The cases at N 256, L 64 and N 512, L 128 place
the test channel's last path at L - 1, 23 to 46 dB below the first, where no
placement on the B/2 grid keeps every window ISI-free.

| N | L | Small build | Large build |
|---|---|---|---|
| 256 | 8 | pass, pass, pass | pass, pass, pass |
| 256 | 64 | fail (19 to 21 windows outside the ISI-free region at each SNR) | fail (19 to 21 windows outside at each SNR) |
| 512 | 8 | fail (3,511 of 27,456 decisions wrong, float chain 3,255, float chain with the estimator's seed decisions 3,553), pass, pass | fail (2,106 of 27,456 wrong, float chain 1,829, with the estimator's seed decisions 2,131), pass, pass |
| 512 | 128 | fail (19 to 21 windows outside at each SNR) | fail (19 to 21 windows outside at each SNR) |
| 1,024 | 8 and 256 | pass at every SNR | pass at every SNR |
| 2,048 | 8 and 512 | pass at every SNR | pass at every SNR |
| 4,096 | 8 and 1,024 | not in the build | pass at every SNR |

In all, 17 of 24 cases pass on the small build (15 in release 1.0) and 23 of
30 on the large (23). The N 512, L 8 cases at 5 dB lose their decisions in
the first frame, where the common-phase gate drops a good seed, as the float
chain with the estimator's own seed decisions shows.

The known issues, including the missed delay-spread target and the failing
top-level tests, are listed in `doc/known_issues.rst`. Layout figures per
unit are in `syn/results.rst`, formal results in `formal/README.rst`,
mutant results in `doc/mutants.rst`, coverage in `doc/coverage.rst` and the
gate-level run of the whole small build in `doc/gate_level.rst`.

## Release notes

Release 1.0 reads 0x10 in the revision field of the ID register
(`VZ_ID_REV` in `sw/vz_ofdmrx_regs.h`). It holds every unit of the
specification in RTL, wired into both builds, and its measured figures are
those of the table above, each with the make target that measured it. The
last changes before the release were these:

- The coarse CFO is taken from the P of the run's reference group, whose
  half windows lie inside the preamble, and from the run sum below an SNR of
  about 9 dB. The bias of the run sum (up to 0.0052 subcarrier at N 4,096) is
  gone, and the drift test at N 4,096 now matches the float chain.
- The rate seeds of the channel estimator cover the supported sampling-clock
  offset, gated by the seeds' significance and precision against the
  preamble's S/N, and the common-phase seed has a gate of its own. The
  constants were chosen on held-out realizations (`make study-seed`).
- A gap in the sequence numbers voids a seed record, and a sequence break or
  a new lock restarts the tracking rates.
- The window schedule writes its issue time and window start through one
  expression each, so every unit's layout is proved equal to its RTL with no
  free point.
- `make pnr-payload` generates the table of payload outputs unknown after
  reset from the gate-level runs.

### Changes since 1.0

The changes below are in the RTL and documents after release 1.0. ID.REV
still reads 0x10.

- The DC removal runs a search gear while the receiver is not locked and
  steps up one gear per own time constant to the programmed shift after lock,
  without a step in its estimate. Acquisition declares no preamble while the
  estimate settles, for 2N groups after reset, a soft reset, a change of
  DC_SHIFT or N and an antenna change at search start, and for N/2 + 8 groups
  after a loss of lock. The false lock during settling from reset is gone
  (`make test-top`, `dc_offset_per_antenna`, `dc_step_in_search`,
  `dc_step_in_lock`). The change was reviewed (design review DG1 to DG7).
- A clipped input sample gives no step to the DC estimate, so an overdriven
  burst leaves no residual that outlasts the signal.
- In lock at DC_SHIFT 12 or more the DC removal measures the residual over
  every FFT window placed from the lock step and corrects the estimate once
  per window, so it no longer follows the signal next to DC. The decisions
  next to DC with a carrier offset and the first-frame 1024-QAM losses of the
  gear-up are gone (`make test-top`, `dc_gear_up_carrier_offset`,
  `dc_gear_up_offset_sweep`, `throughput_decoder_stalls`,
  `qam1024_two_path_backoff`, `k1_dispersive_every_n`), and the estimate is
  read rounded in lock.
- Acquisition reports no search run that holds the residual of a DC change,
  judged by the largest sample sum of its half windows against its largest
  correlation (DC run test), so a DC pulse, a ramp or two steps in a row
  while searching no longer lock the receiver (`make test-top`,
  `dc_pulses_in_search`). Pulses near the noise level can still pass below
  ACQ_THRESH 0x3333, and noise alone passes the threshold at N 256 with one
  or two antennas there (`make study-dc-ratio-cases`).
- Window control takes the best subblock in place of a first estimate's run
  when the timing maximum lies at or past the run's prefix end (design review
  WR1 gives the case it gets wrong).
- The estimator's 48-bit sum Z0 is added in halves with the carry
  registered, so the whole small build meets the clock in synthesis.
- The DFT-domain interpolation of release 1.1 is specified and reviewed
  (design review DR11 to DR28), and its transform engine, set path, model,
  float chain and reset-value study are in. The rest is not built yet (see
  the known issues).
- The long acquisition selection passes 17 of 24 cases on the small build.
- A soft reset withdrawn before SRST_DONE reads 1 no longer leaves the
  streams quiet, and it loses only the rest of the packet cut by the
  close-out. The output buffer and the report assembler keep taking input
  during the request, and afterwards they deliver every symbol and report
  they hold. A symbol or report dropped for room meanwhile is flagged and
  counted as in normal operation (`make test-obuf`, `make test-report`).
- At a loss of lock in the cycle of a symbol issue, window control reports
  that symbol after the older open ones, so reports stay in sequence order.
- The fine CFO loop takes only estimates whose region was derotated under
  the increment loaded at lock, so the first regions after lock no longer
  pull the NCO away from the coarse value.
- After a search start or a DC hold, acquisition starts a run only after a
  valid metric below the threshold, so it no longer locks on the falling
  flank of a cut preamble.
- Acquisition measures each antenna on its own and weights the coarse CFO,
  the plateau reference and the correlator's terms by a shift vector from
  those measures; a strong antenna beside much noisier ones gives its own
  position and coarse CFO.
- The channel estimator weights each antenna's term by its noise in every
  sum over the antennas, leaves antennas without signal out of them, learns
  the tracking rates only from symbols whose pilots are significant, and converts the rates at a change of N or L
  instead of clearing them (design review TK1 to TK6).
- The combiner carries each symbol's output shift, data flag and descriptor
  with its items.
- Without an ISI-free region the window is placed from the held prefix end
  L + E at L + E - min(backoff, B/2), with the symbol's own L and B, so a
  change of L or B no longer leaves it at the new prefix end
  (`noisi_prefix_change`). E takes a later best-subblock end at once and an
  earlier one by one sample per estimate (design review WE1 to WE4).
- The channel estimator's grid-word queue holds 16 words on the large build,
  enough for the lead of a D 6 symbol that starts while a D 24 symbol still
  drains, where 8 words let the interpolation read an overwritten word.
- Three bound checkers that fired on right behaviour were mended (tap delay
  after a short reset, region order across a soft reset, DC gear dwell at
  g + n = 16).
- The report assembler holds a joined report while its output FIFO is full
  and keeps each held half's SNR and FFT saturation flag in a slot of its
  own, so a report is dropped only when the MAC has stalled the port long
  enough to fill the early-half FIFO (`make test-report`, `make test-top`,
  `reports_relock_ready`, `reports_ctrl_toggle_ready`).
- Window control sets aside a first estimate whose step exceeds
  N/32 + 8 + L + 2B, once per lock, and reads the next data symbol as a
  first region again (`late_lock_step_recovered`,
  `late_lock_step_recovered_n4096`). With an ISI-free region the prefix end
  is taken against the last position end at or before L, so at B 32 with L
  an odd multiple of 8 the schedule no longer moves in every symbol
  (`reconfiguration_run_decisions`). The no-ISI rules reviewed with them
  were not built (design review WD1 to WD9).
- The slope-rate seed pairs pilots 3N/(8d) apart instead of at the trackers'
  lag, so its pairs no longer chain across the band, and its gate adds a
  pair-power term. The gate constants and a floor of the common-phase gate
  were calibrated again (`make study-seed`, `make study-seed-lag`, design
  review S1 to S6).
- `dv/known_failures.txt` lists each shortfall with its build and the line
  of the failure message it waives, so every other check of a listed test
  gates the run.

## Known issues

Every known issue, with its reason, figures and the make target that
measured them, is listed in `doc/known_issues.rst`, and the failing tests
among them are in `dv/known_failures.txt`. An integrator should know these
before using the block:

- The delay-spread estimate meets its target for 93.3 % of symbols against
  95 %, and reads below the reference more often at low SNR. The MAC should
  not shorten the prefix on a report taken at low SNR.
- Below about 0 dB no ISI-end estimate is found, and the window keeps the
  error of its lock step.
- Every lock with K = 1 skips two frames before demodulation starts.
- In lock the DC removal holds the search estimate until the first window
  placed from the lock step, and at 5 dB with a carrier offset of 0.9
  subcarrier it adds up to 3 dB of noise on the subcarrier next to DC in
  the first demodulated frame. A change of N in lock that leaves the offset
  4 subcarriers or more, or within 1/16 of a non-zero integer, stops its
  updates until the lock ends. With DC_SHIFT below 12 it steps up gears per
  sample after lock and follows part of the signal next to DC, which costs
  16-QAM decisions there from a carrier offset of 0.6 subcarrier.
- `ACQ_THRESH` resets to Ta 0.25, while the acquisition bounds were measured
  at 0.5. Below Ta 0.25 a DC pulse while searching can still lock the
  receiver on noise (`top/dc_pulses_in_search_low_thresh`).
- A first estimate whose step exceeds N/32 + 8 + L + 2B is set aside once
  per lock and read again, but a wrong step inside that bound, or a second
  wrong one, still leaves a schedule more than about 2B from the prefix that
  is never moved back while the lock is kept.
- Without an ISI-free region no estimate moves the schedule. An echo that
  leaves an ISI-free run of B/2 (`top/noisi_schedule_echo`,
  `top/noisi_echo_new_n`) and a sample-clock offset at L = B with an echo
  (`top/noisi_schedule_drift`, 400 to 2,231 of 97,664 16-QAM decisions
  wrong at 400 ppm) put windows outside the ISI-free part with the lock
  kept. The rules studied for it made legal channels worse and are not
  built (design review WD1 to WD9).
- A search after a missed preamble can lock on the pilots of data symbols at
  Ta 0.25 and lose the lock again one frame later.
- Two data symbols swamped by noise spoil the later symbols of their own
  frame through the time filter.
- Search decides on the sums over all antennas, so beside a best antenna at
  6 to 10 dB per subcarrier, antennas 20 dB noisier, weaker or without
  signal can keep the receiver from locking (`make study-weights-release`).
  Enable only the antennas that carry signal.
- A transmitter carrier 20 to 6 dB below the signal makes the DC run test
  reject about 2 % of preambles (`make study-dc-ratio`).
- The large build is synthesized and timed whole but not laid out.

## Use

The test command is:

```
make test
```

It runs the reference-model self-tests, every unit testbench on the event
simulator and the top-level selection under Verilator, and ends with a line
of passed and failed counts. A shortfall listed in `dv/known_failures.txt`
for its test and build is reported as a known issue and does not fail the
target, while any other failed check of that test does. The other targets are
listed below.

| Target | Function |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | synthesis lint: no latch, combinational loop, undriven or multiply driven net |
| `make test-<unit>` | one unit (`SIM=verilator` for Verilator) |
| `make test-top-long` | acquisition from search at every N of both builds, L 8 and N/4, 5, 15 and 30 dB |
| `make study-check` | loss of lock on a schedule far from the prefix from acquisition's preamble-check position, on held-out locks (model only) |
| `make study-sbc` | ISI-end rules of the correlator on 100 channel realizations (model only) |
| `make study-dc` | search gear, gear-up schedule, hold and window removal of the DC removal, and the DC share of release 1.0 on search runs (model only) |
| `make study-dc-ratio` | DC run test of search runs, chosen and measured on separate draws (model only) |
| `make study-dc-ratio-cases` | failing cases of the DC run test on fresh draws and noise-alone run rates (model only) |
| `make study-commit` | a committed pilot write of the channel estimator on held-out realizations (model only) |
| `make study-dft` | reset values of the DFT interpolation's margins and edge band on held-out channels (model only) |
| `make study-win-drift` | window drift at L = B and 400 ppm without an ISI-free region (window testbench, injected estimates) |
| `make study-noisi-schedule` | schedule moves, a refined lock step and a loss of lock without an ISI-free region, and their failing cases (model only, not built) |
| `make study-weights` | closed-loop model of the input stage, acquisition, correlator and window control with two antenna-weight rules on selection and target sets (model only) |
| `make study-weights-release` | the same model with the release sums beside a weak best antenna (model only) |
| `make study-weights-rtl` | the closed-loop model of the release sums against the RTL on the noisy-antenna case (`WEIGHT_BUILD=small` or `large`); the RTL now reports a found run 21 cycles later and weights its sums by the antenna measures, so the two no longer agree estimate for estimate |
| `make study-wts` | SNR-aware antenna weights on each group's own sums, selection and target draws, and their failing cases (model only, not built) |
| `make study-antenna-weights` | antenna measures of the acquisition and the correlator's weighted terms through the closed loop: held-out noisy-antenna draws, the top-level seeds, loop draws and a fading case (model only) |
| `make study-combining-loss` | combining loss with a noisier or dead antenna, estimate by estimate against the strong antenna alone (model only) |
| `make check-seed-spec` | rate seeds of the estimator model, field by field, against the seed rules and calibrated constants of the specification on 4,000 random streams (model only, under a minute) |
| `make study-seed-class` | slope-seed gate constants by antenna count and a first-frame slope gear (model only, not built) |
| `make formal` | SymbiYosys proofs of the output buffer, FIFO, report joiner and FFT descriptor path |
| `make mutants` | the mutant table, each fault applied to a copy and run against its test (`make -j` runs rows in parallel) |
| `make coverage` | line and branch coverage under Verilator, cover points of the test plan |
| `make synth` | full large build synthesized and timed at the slow corner |
| `make pnr` | the small build unit by unit: synthesis, layout, equivalence and gate-level reset run |
| `make synth-small` | whole small build synthesized at the slow corner |
| `make gate-top` | synthesized small build from unknown state through reset, then the one-frame top-level test |

`make pnr` runs the small build unit by unit from one layout configuration
(`pnr/config.mk`) and one SDC (`syn/vz_ofdmrx.sdc`). The SDC gives every port
of a unit 30 % of the period outside it, so a path that crosses from one unit
into another without a register is allowed 0.7 of the period in each unit (the
statistics read through vz_regs and vz_stats, 1.4 periods in all). The unit
runs therefore do not show that the assembled receiver meets the clock. Paths
between units are timed only by `make synth` and `make synth-small`, whose
wires are estimated (`syn/results.rst`, sections 2 and 4). The commands of the
flow's own tools are in `tools/`, and `tools/README.rst` lists their versions
and which tool runs each step.

## Continuous integration

`.ci/run` installs the Python packages into `build/venv` and passes that
interpreter to every target by its path. It runs lint and synthesis
elaboration one after the other, then starts test, coverage, formal and
mutants together with `make -j$(nproc) ci-steps`, so that the four steps
share one job pool. The coverage report starts when make test has finished,
because it reads the top-level coverage data of that run. Each step writes
its log, exit status, start and end to `build/ci`. The run prints every log,
then a table of the steps with their result and times, and fails when any
step failed or did not start. The proofs get 900 s each and the mutant runs
and their equivalence proofs 1,800 s each, because they share the cores.

Long runs are cut so that make can spread them over the pool and start the
longest first:

- A unit run whose test.mk sets `TB_PARTS_<run>` is split into parts by test
  name, and a last part `<run>_rest` takes every test that no part names.
  The top-level selection is split into 48 parts per build. Under Verilator
  the parts of a run share one model, built once by its own target.
- The units start longest first (`TEST_FIRST` in the Makefile), the proofs
  longest first (`FORMAL_PROOFS`) and each proof in its own folder.
- Every mutant row is a make job. The three rows with an equivalence proof
  start it beside their simulation, and the rows of the units with the
  longest tests start first (`MUTANT_FIRST`).

The last `.ci/run` on a fresh clone with an empty HOME ran every step in
2,059 s on eight cores, with other unit-test jobs sharing the machine for
its first part, and passed. That is above the half hour that
CI aims at: the top-level tests of this release's fault cases run several
channel realizations each, and the test step sets the end of the job pool.
The table gives the steps of the run, with the times of the long steps from
the start of the job pool.

| Step | Make target | Result | Time |
|---|---|---|---|
| lint | `make lint` | passed | 10 s |
| elab | `make elab` | passed | 1 s |
| test | `make test` | passed, 808 passed, 0 failed, 32 failed runs of tests as listed in `dv/known_failures.txt` | 2,034 s |
| mutants | `make mutants` | passed, 26 killed, 3 proved equivalent, 1 waived | 1,541 s |
| coverage | `make coverage` | passed | 1,133 s |
| formal | `make formal` | passed, 17 proofs | 430 s |
| coverage report | `make coverage-report` | passed, 91.0 % of lines, 96.6 % of branches, 39 of 39 cover points | 6 s |

The longest single jobs set the shortest possible run. Measured earlier one
at a time, the proof of mutant row 8 took 325 to 581 s of processor time,
`target_figures_realizations` of the correlator 337 s and the top-level
model of the large build with coverage 253 s.
