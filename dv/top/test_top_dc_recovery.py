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


@cocotb.test()
async def late_lock_step_recovered(dut):
    """N 2,048, L 8, B 8, first estimate 56 late: windows in the prefix after the first frame."""
    cfg = Config(n=2048, l=8, b=8, d=24, bits=2, k=2)
    configs = [cfg] * LATE_FRAMES
    num_ant = int(dut.NUM_ANT.value)
    paths = scenario.flat_gains(np.random.default_rng(cfg.n + 5), num_ant)
    run = await jump_run(dut, configs, paths, late_first_region(LATE_JUMP), "")
    report, decoded, windows, base = run["report"], run["decoded"], run["windows"], run["base"]
    stats = run["stats"]
    note_reports(run, "")
    report.check(stats["OVF"] == 0 and stats["OB_DROP"] == 0,
                 f"{stats['OVF']} input overflows, {stats['OB_DROP']} output-buffer drops")
    await check_counts(report, run["harness"], windows, run["delivered"])
    if base is None:
        report.done()

    # The case: a lock step beyond the acquisition bound that leaves the
    # schedule more than 2B late, from a first region at data symbol 1
    late = acquisition_late(run["stimulus"], cfg)
    bound = cfg.n // 32 + 8
    report.note(f"acquisition late by {late} in the model, bound {bound}")
    located = window_starts(run["stimulus"], windows, base, run["delay_of"],
                            reach=2 * LATE_JUMP)
    note_timing(run, "", located)
    first_region = next((r for r in decoded if r["flags"] >> HDL["FLAG_LOCK_FIRST"] & 1), None)
    demodulated = sorted({frame_of(d, base) for d, _ in scenario.demodulated(windows)
                          if frame_of(d, base) < LATE_FRAMES})
    if not report.check(first_region is not None and frame_of(first_region, base) == 0
                        and first_region["sym"] == 1 and bool(demodulated),
                        f"no first region at data symbol 1 of the lock frame or no frame "
                        f"demodulated, demodulated frames {demodulated}"):
        report.done()
    first_frame = demodulated[0]
    preamble = next((r for r in decoded if frame_of(r, base) == first_frame and r["sym"] == 0),
                    None)
    step = None if preamble is None else move_steps(decoded, first_region["seq"],
                                                     preamble["seq"])
    first_offset = next((o for d, o, _ in sorted(located.values(), key=lambda v: v[2])
                         if frame_of(d, base) == first_frame and not scenario.is_train(d)), None)
    report.note(f"lock step {step}, first window of frame {first_frame} at {first_offset} from "
                f"the body, demodulated frames {demodulated}")
    if not report.check(step is not None and step > bound and first_offset is not None
                        and first_offset > 2 * cfg.b,
                        f"the case no longer arises: lock step {step} and frame {first_frame} "
                        f"window at {first_offset} from the body, where a step above {bound} "
                        f"and a window more than {2 * cfg.b} late are needed"):
        report.done()

    # Either the lock is kept and the windows are back in the prefix after
    # the first demodulated frame, or the lock is dropped and the new lock
    # demodulates right from its second demodulated frame.
    if stats["LOCK_LOST"] == 0:
        report.check(stats["LOCK_ACQ"] == 1, f"lock acquired {stats['LOCK_ACQ']} times")
        judged = set(range(first_frame + 1, LATE_FRAMES))
        if report.check(bool(judged), f"no frame after the first demodulated frame "
                                      f"{first_frame}"):
            check_windows_and_decisions(report, run, located, judged, "")
    else:
        relocks = [r for r in decoded if r["flags"] >> HDL["FLAG_LOCK_FIRST"] & 1]
        report.check(stats["LOCK_ACQ"] >= 2 and len(relocks) >= 2,
                     f"lock lost {stats['LOCK_LOST']} times, acquired {stats['LOCK_ACQ']} "
                     f"times, {len(relocks)} first regions")
        if len(relocks) >= 2:
            after = {frame_of(d, base) for d, _ in scenario.demodulated(windows)
                     if ((d["seq"] - relocks[-1]["seq"]) & 0xFFFF) < 0x8000}
            judged = set(range(min(after, default=LATE_FRAMES) + 1, LATE_FRAMES))
            report.note(f"frames demodulated after the new lock {sorted(after)}")
            if report.check(bool(judged), "no frame demodulated after the new lock's first "
                                          "within the run"):
                check_windows_and_decisions(report, run, located, judged, "after the new lock: ")
    report.done()


# -----------------------------------------------------------------------------
# DC pulses on one antenna while searching
# -----------------------------------------------------------------------------
# Noise only, with the offset of antenna DC_STEP_ANTENNA raised to 5 % of full
# scale and lowered again after N/2 - 3N/16 to N/2 + 3N/16 groups. Rise and
# fall lie about N/2 apart, so both half windows of the lag N/2 metric see the
# same settling.

PULSE_NOISE_RMS = 300.0
PULSE_COUNT = 13
PULSE_SPACING_FFTS = 3


def pulse_stimulus(cfg, num_ant, seed):
    n = cfg.n
    first = 3 * n
    groups = first + PULSE_COUNT * PULSE_SPACING_FFTS * n + 3 * n
    rng = np.random.default_rng(seed)
    sigma = PULSE_NOISE_RMS / np.sqrt(2)
    rows = sigma * (rng.normal(size=(num_ant, groups)) + 1j * rng.normal(size=(num_ant, groups)))
    strobes = channel.strobe(rows, num_ant, skew=[a % 4 for a in range(num_ant)], seed=seed)
    widths = np.rint(np.linspace(n // 2 - 3 * n // 16, n // 2 + 3 * n // 16,
                                 PULSE_COUNT)).astype(int)
    pulses = [(first + p * PULSE_SPACING_FFTS * n, int(w)) for p, w in enumerate(widths)]
    offsets = [np.zeros(groups, complex) for _ in range(num_ant)]
    for rise, width in pulses:
        offsets[DC_STEP_ANTENNA][rise: rise + width] = to_lsb(DC_STEP_FIVE)
    stimulus = Stimulus([], [], rows, groups, strobes, connected=list(range(num_ant)))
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
        harness = await start(dut)
        report = Report(dut._log)
        num_ant = harness.num_ant
        ant_en = (1 << num_ant) - 1
        cfg = Config(n=256, l=32, b=8, d=12, bits=4, k=k)
        configs = [cfg] * frames
        stimulus = scenario.build(configs, num_ant, list(range(num_ant)), cfo=spacings / cfg.n,
                                  seed=seed)
        settings = await setup(harness, cfg, ant_en)
        stats = await play(harness, stimulus)
        windows, delivered, tail = collect(harness, report)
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
            failures += report.failures
            continue
        demodulated = sorted({frame_of(d, base) for d, _ in scenario.demodulated(windows)
                              if frame_of(d, base) < frames})
        if not report.check(bool(demodulated) and demodulated[0] < frames - 2,
                            f"{label}demodulated frames {demodulated}"):
            failures += report.failures
            continue
        judged = set(range(demodulated[0] + 1, frames))
        report.check(set(demodulated) >= judged, f"{label}frames {sorted(judged)} not all "
                                                 f"demodulated: {demodulated}")
        first = {demodulated[0]}
        wrong, zeros, total = decision_errors(stimulus, windows, delivered, base, first)
        report.note(f"{label}first demodulated frame {demodulated[0]}: {wrong} of {total} "
                    f"decisions wrong, {zeros} zero")
        by_frame = {f: int(decision_errors(stimulus, windows, delivered, base, {f})[0])
                    for f in sorted(judged)}
        report.note(f"{label}wrong decisions by frame {by_frame}")
        wrong, zeros, total = decision_errors(stimulus, windows, delivered, base, judged)
        bits = len(judged) * sum(tx.data_count(cfg, j) * cfg.bits for j in range(1, k + 1))
        report.note(f"{label}frames {sorted(judged)}: {wrong} of {total} decisions wrong, "
                    f"{zeros} zero")
        report.check(total == bits, f"{label}{total} of {bits} soft bits delivered after the "
                                    "first demodulated frame")
        report.check(wrong == 0 and zeros == 0,
                     f"{label}{wrong} of {total} decisions wrong and {zeros} zero after the "
                     "first demodulated frame")
        failures += report.failures
    scenario.finish(failures)
