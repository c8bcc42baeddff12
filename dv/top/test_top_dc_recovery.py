# =============================================================================
# test_top_dc_recovery.py : late lock step and DC removal at the top level
# =============================================================================

import numpy as np

import cocotb

from vzmodel import channel, tx
from vzmodel.tx import Config

import scenario
from scenario import Report, Stimulus
from test_top import (DC_STEP_ANTENNA, DC_STEP_FIVE, FULL_SCALE, add_offsets, check_counts,
                      collect, play, setup, start, to_lsb)
from test_top_sched import (acquisition_late, decision_errors, jump_run, lock_base, move_steps,
                            note_reports, note_timing, window_starts)
from vztop import HDL, split_symbols


def frame_of(desc, base):
    return (desc["frame"] - base) & 0xFFFF


def data_windows(windows, base, frames):
    return [d for d, _ in scenario.demodulated(windows) if d["sym"] and frame_of(d, base) in frames]


# -----------------------------------------------------------------------------
# Late lock step at L 8, B 8
# -----------------------------------------------------------------------------
# Data symbol 1 of the lock frame is the first region. The link delay rises
# by LATE_JUMP at its start and falls back at the start of the next symbol
# plus the jump, so the first region arrives whole and late while every later
# symbol is on time. The first estimate steps the schedule onto the late
# symbol, which leaves it LATE_JUMP late for the rest of the run, more than
# 2B + L, where no later region holds the prefix. The jump is kept small
# enough for the first region's widening of N/16 to hold the late prefix end
# together with the acquisition error, which the acquisition model puts at
# about 75 groups early here.

LATE_JUMP = 56
LATE_FRAMES = 5


def late_first_region(jump):
    return [(0, 0, 0, 0), (0, 1, 0, jump), (0, 2, jump, 0)]


def check_windows_and_decisions(report, run, located, frames, label):
    """Windows inside the prefix and every decision right in the frames."""
    base, windows, stimulus = run["base"], run["windows"], run["stimulus"]
    outside = [(frame_of(d, base), d["sym"], o) for d, o, _ in located.values()
               if frame_of(d, base) in frames and not scenario.is_train(d)
               and not -(8 * d["l_code"]) <= o <= 0]
    report.check(not outside, f"{label}{len(outside)} windows of frames {sorted(frames)} "
                              f"outside the prefix, first (frame, symbol, offset) {outside[:3]}")
    expected = sum(stimulus.configs[f].k for f in frames)
    windowed = data_windows(windows, base, frames)
    report.check(len(windowed) == expected,
                 f"{label}{len(windowed)} of {expected} data symbols of frames {sorted(frames)} "
                 "windowed")
    wrong, zeros, total = decision_errors(stimulus, windows, run["delivered"], base, frames)
    report.note(f"{label}frames {sorted(frames)}: {wrong} of {total} decisions wrong, "
                f"{zeros} zero")
    bits = sum(tx.data_count(stimulus.configs[f], j) * stimulus.configs[f].bits
               for f in frames for j in range(1, stimulus.configs[f].k + 1))
    report.check(total == bits, f"{label}{total} of {bits} soft bits of frames "
                                f"{sorted(frames)} delivered")
    report.check(wrong == 0, f"{label}{wrong} of {total} decisions wrong in frames "
                             f"{sorted(frames)}")
    report.check(zeros == 0, f"{label}{zeros} of {total} soft bits zero in frames "
                             f"{sorted(frames)}")


async def late_step_case(dut, cfg, label, seed=None):
    """Failures of one late lock step run, or the case not reached. The seed
    draws the antenna gains and the transmitted data."""
    configs = [cfg] * LATE_FRAMES
    num_ant = int(dut.NUM_ANT.value)
    if seed is None:
        seed = cfg.n + LATE_FRAMES
    paths = scenario.flat_gains(np.random.default_rng(seed), num_ant)
    run = await jump_run(dut, configs, paths, late_first_region(LATE_JUMP), label, seed=seed)
    report, decoded, windows, base = run["report"], run["decoded"], run["windows"], run["base"]
    stats = run["stats"]
    note_reports(run, label)
    report.check(stats["OVF"] == 0 and stats["OB_DROP"] == 0,
                 f"{label}{stats['OVF']} input overflows, {stats['OB_DROP']} output-buffer drops")
    await check_counts(report, run["harness"], windows, run["delivered"])
    if base is None:
        return report.failures

    # The case: a first region at data symbol 1, late by the jump
    late = acquisition_late(run["stimulus"], cfg)
    bound = cfg.n // 32 + 8
    report.note(f"{label}acquisition late by {late} in the model, bound {bound}")
    located = window_starts(run["stimulus"], windows, base, run["delay_of"],
                            reach=2 * LATE_JUMP)
    note_timing(run, label, located)
    first_region = next((r for r in decoded if r["flags"] >> HDL["FLAG_LOCK_FIRST"] & 1), None)
    demodulated = sorted({frame_of(d, base) for d, _ in scenario.demodulated(windows)
                          if frame_of(d, base) < LATE_FRAMES})
    if not report.check(first_region is not None and frame_of(first_region, base) == 0
                        and first_region["sym"] == 1 and bool(demodulated),
                        f"{label}no first region at data symbol 1 of the lock frame or no "
                        f"frame demodulated, demodulated frames {demodulated}"):
        return report.failures
    first_frame = demodulated[0]
    preamble = next((r for r in decoded if frame_of(r, base) == first_frame and r["sym"] == 0),
                    None)
    step = None if preamble is None else move_steps(decoded, first_region["seq"],
                                                     preamble["seq"])
    first_offset = next((o for d, o, _ in sorted(located.values(), key=lambda v: v[2])
                         if frame_of(d, base) == first_frame and not scenario.is_train(d)), None)
    # The stimulus makes the case, so the step is only noted: a step held to
    # the bound and one beyond it that later moves bring back both meet the
    # rule below.
    report.note(f"{label}lock step {step} against the acquisition bound {bound}, first "
                f"window of frame {first_frame} at {first_offset} from the body, "
                f"demodulated frames {demodulated}")

    # Either the lock is kept and the windows are back in the prefix after
    # the first demodulated frame, or the lock is dropped and the new lock
    # demodulates right from its second demodulated frame.
    if stats["LOCK_LOST"] == 0:
        report.check(stats["LOCK_ACQ"] == 1, f"{label}lock acquired {stats['LOCK_ACQ']} times")
        judged = set(range(first_frame + 1, LATE_FRAMES))
        if report.check(bool(judged), f"{label}no frame after the first demodulated frame "
                                      f"{first_frame}"):
            check_windows_and_decisions(report, run, located, judged, label)
    else:
        relocks = [r for r in decoded if r["flags"] >> HDL["FLAG_LOCK_FIRST"] & 1]
        report.check(stats["LOCK_ACQ"] >= 2 and len(relocks) >= 2,
                     f"{label}lock lost {stats['LOCK_LOST']} times, acquired "
                     f"{stats['LOCK_ACQ']} times, {len(relocks)} first regions")
        if len(relocks) >= 2:
            after = {frame_of(d, base) for d, _ in scenario.demodulated(windows)
                     if ((d["seq"] - relocks[-1]["seq"]) & 0xFFFF) < 0x8000}
            judged = set(range(min(after, default=LATE_FRAMES) + 1, LATE_FRAMES))
            report.note(f"{label}frames demodulated after the new lock {sorted(after)}")
            if report.check(bool(judged), f"{label}no frame demodulated after the new lock's "
                                          "first within the run"):
                check_windows_and_decisions(report, run, located, judged,
                                            f"{label}after the new lock: ")
    return report.failures


# Eight realizations of antenna gains and data

LATE_SEEDS = tuple(range(2048 + LATE_FRAMES, 2048 + LATE_FRAMES + 8))


@cocotb.test()
async def late_lock_step_recovered(dut):
    """N 2,048, L 8, B 8, first estimate 56 late: windows in the prefix after the first frame."""
    cfg = Config(n=2048, l=8, b=8, d=24, bits=2, k=2)
    failures = []
    for seed in LATE_SEEDS:
        failures += await late_step_case(dut, cfg, f"seed {seed}: ", seed)
    scenario.finish(failures)


# The same jump at N 4,096 with 1024-QAM. The acquisition model times the
# lock preamble about 150 groups early here, so the step comes out near 210,
# inside the first region's widening of 256.


@cocotb.test()
async def late_lock_step_recovered_n4096(dut):
    """Large build, N 4,096, 1024-QAM, first estimate 56 late: as at N 2,048."""
    if int(dut.LOG2_NMAX.value) < 12:
        return
    cfg = Config(n=4096, l=8, b=8, d=24, bits=10, k=2)
    scenario.finish(await late_step_case(dut, cfg, "N4096: "))


# -----------------------------------------------------------------------------
# DC pulses on one antenna while searching
# -----------------------------------------------------------------------------
# Noise only, with the offset of antenna DC_STEP_ANTENNA raised to 5 % of full
# scale and lowered again after N/2 + jN/32 groups, j = -6 to 6. Rise and
# fall lie about N/2 apart, so both half windows of the lag N/2 metric see the
# same settling.

PULSE_NOISE_RMS = 300.0
PULSE_COUNT = 13
PULSE_SPACING_FFTS = 3


def pulse_stimulus(cfg, num_ant, seed, with_pulses=True):
    """The pulse stream, or with with_pulses False its noise twin: the same
    rows and strobes without the offsets."""
    n = cfg.n
    first = 3 * n
    groups = first + PULSE_COUNT * PULSE_SPACING_FFTS * n + 3 * n
    rng = np.random.default_rng(seed)
    sigma = PULSE_NOISE_RMS / np.sqrt(2)
    rows = sigma * (rng.normal(size=(num_ant, groups)) + 1j * rng.normal(size=(num_ant, groups)))
    strobes = channel.strobe(rows, num_ant, skew=[a % 4 for a in range(num_ant)], seed=seed)
    widths = [n // 2 + j * n // 32 for j in range(-(PULSE_COUNT // 2), PULSE_COUNT // 2 + 1)]
    pulses = [(first + p * PULSE_SPACING_FFTS * n, int(w)) for p, w in enumerate(widths)]
    offsets = [np.zeros(groups, complex) for _ in range(num_ant)]
    for rise, width in pulses:
        offsets[DC_STEP_ANTENNA][rise: rise + width] = to_lsb(DC_STEP_FIVE)
    stimulus = Stimulus([], [], rows, groups, strobes, connected=list(range(num_ant)))
    if with_pulses:
        add_offsets(stimulus, offsets)
    return stimulus, pulses


@cocotb.test()
async def dc_pulses_in_search(dut):
    """Noise and 13 DC pulses of 5 % on one antenna while searching, N 256 and 512: no lock."""
    failures = []
    for n in (256, 512):
        label = f"N{n}: "
        harness = await start(dut)
        report = Report(dut._log)
        cfg = Config(n=n, l=n // 4, b=16, d=12, bits=2, k=2)
        stimulus, pulses = pulse_stimulus(cfg, harness.num_ant, n + 9)
        report.note(f"{label}pulses (rise group, width) {pulses}")
        await setup(harness, cfg, (1 << harness.num_ant) - 1)
        report.check(await harness.read("ACQ_THRESH") == HDL["RV_ACQ_THRESH"],
                     f"{label}ACQ_THRESH is not at its reset value")
        start_cycle = int(dut.cycle.value)
        stats = await play(harness, stimulus)
        # group of each first region's report, a little after its lock
        packets, _ = split_symbols(harness.reports())
        firsts = [(p.beats[0].cycle - start_cycle) // 4 for p in packets if len(p.beats) == 3
                  and scenario.decode_report(p.beats)["flags"] >> HDL["FLAG_LOCK_FIRST"] & 1]
        report.check(stats["LOCK_ACQ"] == 0,
                     f"{label}{stats['LOCK_ACQ']} locks on noise, reports of a first region "
                     f"near groups {firsts}")
        windows, delivered, _ = collect(harness, report)
        report.check(not delivered, f"{label}{len(delivered)} symbols delivered from noise")
        failures += report.failures
    scenario.finish(failures)


# ACQ_THRESH between the search ceiling e^-2 (0x22A6) and its reset value,
# where the register description still requires the protection. 0x22A6 is
# the lowest value covered.

LOW_THRESHOLDS = (0x3333, 0x2400, 0x22A6)


async def pulse_play(dut, cfg, threshold, with_pulses, label):
    """Lock groups, delivered-symbol groups and failures of one play."""
    harness = await start(dut)
    report = Report(dut._log)
    stimulus, pulses = pulse_stimulus(cfg, harness.num_ant, cfg.n + 9, with_pulses)
    if with_pulses:
        report.note(f"{label}pulses (rise group, width) {pulses}")
    await harness.write("ACQ_THRESH", threshold)
    await setup(harness, cfg, (1 << harness.num_ant) - 1)
    report.check(await harness.read("ACQ_THRESH") == threshold,
                 f"{label}ACQ_THRESH reads 0x{await harness.read('ACQ_THRESH'):04X}")
    start_cycle = int(dut.cycle.value)
    stats = await play(harness, stimulus)
    packets, _ = split_symbols(harness.reports())
    locks = [(p.beats[0].cycle - start_cycle) // 4 for p in packets if len(p.beats) == 3
             and scenario.decode_report(p.beats)["flags"] >> HDL["FLAG_LOCK_FIRST"] & 1]
    _, delivered, _ = collect(harness, report)
    symbols = [(s.beats[0].cycle - start_cycle) // 4 for s in delivered]
    report.note(f"{label}{stats['LOCK_ACQ']} locks, first regions near groups {locks}, "
                f"{len(symbols)} symbols delivered near groups {symbols}")
    report.check(stats["LOCK_ACQ"] == len(locks),
                 f"{label}{stats['LOCK_ACQ']} locks for {len(locks)} first-region reports")
    return locks, symbols, report.failures


@cocotb.test()
async def dc_pulses_in_search_low_thresh(dut):
    """The pulses of dc_pulses_in_search at ACQ_THRESH 0x3333, 0x2400 and 0x22A6: no lock."""
    failures = []
    for n in (256, 512):
        cfg = Config(n=n, l=n // 4, b=16, d=12, bits=2, k=2)
        for threshold in LOW_THRESHOLDS:
            label = f"N{n} ACQ_THRESH 0x{threshold:04X}: "
            locks, symbols, seen = await pulse_play(dut, cfg, threshold, True, label)
            report = Report(dut._log)
            report.check(not locks, f"{label}{len(locks)} locks on noise, reports of a first "
                                    f"region near groups {locks}")
            report.check(not symbols, f"{label}{len(symbols)} symbols delivered from noise")
            failures += seen + report.failures
    scenario.finish(failures)


# -----------------------------------------------------------------------------
# DC pulses against their noise twin
# -----------------------------------------------------------------------------
# The noise alone can pass the threshold at N 256 below 0x3333, so a lock of
# the pulse stream is judged against the same noise played without the
# pulses. A lock is placed by the first beat of its first-region report,
# which follows the reported preamble time by the same pipeline in both
# plays. A lock of the pulse stream is caused by DC when the twin has no lock
# within N/32 + 8 groups of it. That includes a run that a residual lengthens
# from a noise burst too short to be reported on its own. Every delivered
# symbol must likewise have one of the twin within N/32 + 8 groups.

TWIN_THRESHOLDS = (0x2400, 0x22A6)


def unmatched(groups, twin_groups, reach):
    """Groups with no twin group within reach, each twin group used once."""
    free = list(twin_groups)
    out = []
    for g in groups:
        near = [t for t in free if abs(t - g) <= reach]
        if near:
            free.remove(min(near, key=lambda t: abs(t - g)))
        else:
            out.append(g)
    return out


@cocotb.test()
async def dc_pulses_noise_twin(dut):
    """The pulses of dc_pulses_in_search at 0x2400 and 0x22A6, N 256 and 512,
    against their noise twin: no lock and no symbol without one of the twin."""
    failures = []
    for n in (256, 512):
        cfg = Config(n=n, l=n // 4, b=16, d=12, bits=2, k=2)
        reach = n // 32 + 8
        for threshold in TWIN_THRESHOLDS:
            label = f"N{n} ACQ_THRESH 0x{threshold:04X}: "
            locks, symbols, seen = await pulse_play(dut, cfg, threshold, True, label)
            twin_locks, twin_symbols, twin_seen = await pulse_play(dut, cfg, threshold, False,
                                                                   f"{label}twin: ")
            failures += seen + twin_seen
            report = Report(dut._log)
            extra = unmatched(locks, twin_locks, reach)
            report.check(not extra, f"{label}{len(extra)} locks caused by DC, first regions near "
                                    f"groups {extra}, twin locks near {twin_locks}")
            extra = unmatched(symbols, twin_symbols, reach)
            report.check(not extra, f"{label}{len(extra)} symbols delivered without one of the "
                                    f"twin, first near groups {extra[:4]}")
            failures += report.failures
    scenario.finish(failures)


# -----------------------------------------------------------------------------
# DC gear-up with a carrier offset
# -----------------------------------------------------------------------------
# The gear-up after lock lasts 63.75 FFT lengths, 28 frames at K 1 with N 256
# and L 32. At an offset of 0.9 subcarrier the subcarrier next to DC lies 0.1
# spacings from DC at the removal's input. Transmitter seed 1 gives wrong
# decisions there after the first demodulated frame with either sign, where
# seeds 2 to 4 and K 6 with seeds 1 to 6 gave none.

GEAR_CASES = (
    (1, 0.9, 12, 1),
    (1, -0.9, 12, 1),
)


@cocotb.test()
async def dc_gear_up_carrier_offset(dut):
    """N 256, K 1, 16-QAM, carrier offset of 0.9 either way: no wrong decision after frame 1."""
    failures = []
    for k, spacings, frames, seed in GEAR_CASES:
        label = f"K{k} {spacings:+} subcarrier seed {seed}: "
        failures += await gear_up_case(dut, 4, k, spacings, frames, seed, label)
    scenario.finish(failures)


# -----------------------------------------------------------------------------
# DC gear-up offset sweep
# -----------------------------------------------------------------------------
# 16-QAM at 0.6 and 0.75 subcarrier of either sign, K 1 on three transmitter
# seeds and K 6 on two, and 64-QAM at 0.9, where the programmed gear leaves
# no margin next to DC. Five K 6 frames cover the 32 FFT lengths below gear 13.

SWEEP_OFFSETS = (0.6, -0.6, 0.75, -0.75)
SWEEP_CASES = (
    [(4, 1, spacings, 12, seed) for seed in (1, 2, 3) for spacings in SWEEP_OFFSETS]
    + [(4, 6, spacings, 5, seed) for seed in (1, 2) for spacings in SWEEP_OFFSETS]
    + [(6, 1, spacings, 12, 1) for spacings in (0.9, -0.9)]
)


async def offset_case(dut, cfg, spacings, frames, seed, label, judged_frames=2):
    """Failures of one run with a carrier offset: nothing wrong or zero after
    the first demodulated frame, of which judged_frames or more follow."""
    harness = await start(dut)
    report = Report(dut._log)
    num_ant = harness.num_ant
    ant_en = (1 << num_ant) - 1
    configs = [cfg] * frames
    stimulus = scenario.build(configs, num_ant, list(range(num_ant)), cfo=spacings / cfg.n,
                              seed=seed)
    settings = await setup(harness, cfg, ant_en)
    stats = await play(harness, stimulus)
    windows, delivered, _ = collect(harness, report)
    report.note(f"{label}statistics at the end of the frames: {stats}")
    report.check(stats["OVF"] == 0 and stats["OB_DROP"] == 0,
                 f"{label}{stats['OVF']} input overflows, {stats['OB_DROP']} drops")
    report.check(stats["LOCK_ACQ"] == 1 and stats["LOCK_LOST"] == 0,
                 f"{label}lock acquired {stats['LOCK_ACQ']} times, lost "
                 f"{stats['LOCK_LOST']} times")
    scenario.compare_chain(report, windows, delivered, settings, label)
    decoded = scenario.check_reports(report, harness.reports(), windows, label)
    await check_counts(report, harness, windows, delivered)
    base, _ = lock_base(report, decoded, label)
    if base is None:
        return report.failures

    demodulated = sorted({frame_of(d, base) for d, _ in scenario.demodulated(windows)
                          if frame_of(d, base) < frames})
    if not report.check(bool(demodulated) and demodulated[0] < frames - judged_frames,
                        f"{label}demodulated frames {demodulated}"):
        return report.failures
    judged = set(range(demodulated[0] + 1, frames))
    report.check(set(demodulated) >= judged, f"{label}frames {sorted(judged)} not all "
                                             f"demodulated: {demodulated}")
    wrong, zeros, total = decision_errors(stimulus, windows, delivered, base, {demodulated[0]})
    report.note(f"{label}first demodulated frame {demodulated[0]}: {wrong} of {total} "
                f"decisions wrong, {zeros} zero")
    by_frame = {f: int(decision_errors(stimulus, windows, delivered, base, {f})[0])
                for f in sorted(judged)}
    report.note(f"{label}wrong decisions by frame {by_frame}")

    wrong, zeros, total = decision_errors(stimulus, windows, delivered, base, judged)
    bits_sent = len(judged) * sum(tx.data_count(cfg, j) * cfg.bits for j in range(1, cfg.k + 1))
    report.check(total == bits_sent, f"{label}{total} of {bits_sent} soft bits delivered "
                                     "after the first demodulated frame")
    report.check(wrong == 0 and zeros == 0,
                 f"{label}{wrong} of {total} decisions wrong and {zeros} zero after the "
                 "first demodulated frame")
    return report.failures


async def gear_up_case(dut, bits, k, spacings, frames, seed, label):
    """Failures of one gear-up run: nothing wrong or zero after the first frame."""
    cfg = Config(n=256, l=32, b=8, d=12, bits=bits, k=k)
    return await offset_case(dut, cfg, spacings, frames, seed, label)


@cocotb.test()
async def dc_gear_up_offset_sweep(dut):
    """N 256, 16-QAM at K 1 and 6 with offsets of 0.6 and 0.75, 64-QAM at 0.9: as above."""
    failures = []
    for bits, k, spacings, frames, seed in SWEEP_CASES:
        label = f"{1 << bits}-QAM K{k} {spacings:+} subcarrier seed {seed}: "
        failures += await gear_up_case(dut, bits, k, spacings, frames, seed, label)
    scenario.finish(failures)


# -----------------------------------------------------------------------------
# DC window removal with a carrier offset, 1024-QAM
# -----------------------------------------------------------------------------
# Every offset runs at K 1 and K 6, at N 256 on the small build with three
# frames judged after the first demodulated frame, and at the build's
# largest N (2,048 and 4,096) with one frame judged, which holds each build
# to about five minutes.

WINDOW_OFFSETS = (0.9, -0.9, 0.6, -0.3)


def window_cases(log2_nmax):
    """(N, K, offset, judged frames) of every run on the build."""
    cases = []
    if log2_nmax < 12:
        cases += [(256, k, spacings, 3) for k in (1, 6) for spacings in WINDOW_OFFSETS]
    cases += [(1 << log2_nmax, k, spacings, 1) for k in (1, 6) for spacings in WINDOW_OFFSETS]
    return cases


@cocotb.test()
async def dc_window_offsets_qam1024(dut):
    """1024-QAM, noiseless, offsets of +0.9, -0.9, +0.6 and -0.3: no wrong or
    zero soft bit after the first demodulated frame."""
    failures = []
    for n, k, spacings, judged in window_cases(int(dut.LOG2_NMAX.value)):
        label = f"N{n} K{k} {spacings:+} subcarrier: "
        cfg = Config(n=n, l=n // 8, b=8, d=12, bits=10, k=k)
        frames = (3 if k == 1 else 2) + judged
        failures += await offset_case(dut, cfg, spacings, frames, 1, label, judged)
    scenario.finish(failures)
