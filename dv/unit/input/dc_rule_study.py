# =============================================================================
# dc_rule_study.py : DC rule of search runs below the reset threshold
# =============================================================================
"""Search runs on DC changes and on preambles for ACQ_THRESH from 0.1353 up.

Besides a group of the run that carries DC, the candidate rule rejects a run
when the DC part |D_cur|·|D_half|/(N/2) of its reference group reaches the
fraction F of its |P|, or when a group within the M groups before it carries
DC. With the guard, only groups at least N groups after a restart of the
sums count for M.
"""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import dc_pulse_study as study  # noqa: E402

am = study.am
channel = study.channel

THRESHOLDS = (0.1353, 0.15, 0.20, 0.25)
LEVEL = 1 / 8
INPUT_RMS = 2896.0
FRACTIONS = (1 / 4, 1 / 8, 1 / 16)
MEMORIES = (0.0, 0.25, 0.5, 1.0)
MARGIN_DB = 3.0
LOCKED_GEAR = 14
STEP_SIZES = (1.0, 2.0, 4.0, 8.0)
RELOCK_LIMIT = 4.0
CALIBRATION_SEED = 94000
TARGET_SEED = 96000


def candidates():
    out = []
    for fraction in FRACTIONS:
        for memory in MEMORIES:
            for guard in ((False,) if memory == 0.0 else (False, True)):
                out.append((fraction, memory, guard))
    return out


def label(candidate):
    fraction, memory, guard = candidate
    return f"F 1/{round(1 / fraction):<2d} M {memory:4.2f}N{' guard' if guard else '      '}"


# -----------------------------------------------------------------------------
# Group values and runs
# -----------------------------------------------------------------------------
class Groups:
    """Per-group values of the float search on antennas x time samples y.
    Index i is the group whose newer half window ends at sample i + N/2.
    Groups before first_valid have no valid metric, as after a restart."""

    def __init__(self, y, n, first_valid=None):
        half = n // 2
        cur, old = y[:, half:], y[:, :-half]
        window = study.window_sum
        self.n = n
        self.first_valid = half if first_valid is None else first_valid
        self.p = window(np.sum(cur * np.conj(old), axis=0), half)
        self.r = np.maximum(window(np.sum(np.abs(cur) ** 2, axis=0), half),
                            window(np.sum(np.abs(old) ** 2, axis=0), half))
        dc_cur = window(np.sum(cur, axis=0), half)
        dc_half = window(np.sum(old, axis=0), half)
        self.p[:self.first_valid], self.r[:self.first_valid] = 0, 0
        energy = self.r > 0
        safe = np.where(energy, self.r, 1.0)
        self.ratio = np.where(energy, np.abs(self.p) / safe, 0.0)
        self.share = np.where(energy, np.maximum(np.abs(dc_cur) ** 2, np.abs(dc_half) ** 2)
                              / (half * safe), 0.0)
        self.dc_part = (np.abs(dc_cur) * np.abs(dc_half)
                        / (half * np.maximum(np.abs(self.p), 1e-9)))

    def runs(self, ta):
        above = (self.ratio >= ta) & (self.r > 0)
        edges = np.flatnonzero(np.diff(np.concatenate([[0], above.astype(int), [0]])))
        return [Run(self, start, end) for start, end in zip(edges[::2], edges[1::2])
                if study.PLATEAU <= end - start <= 2 * self.n]


class Run:
    def __init__(self, groups, start, end):
        n = groups.n
        self.start, self.end = int(start), int(end)
        self.reference = self.start + int(np.argmax(groups.ratio[start:end]))
        self.share = groups.share[start:end].max()
        self.dc_part = groups.dc_part[self.reference]
        self.earlier = {}
        for memory in MEMORIES:
            for guard in (False, True):
                first = max(0, self.start - int(memory * n))
                if guard:
                    first = max(first, groups.first_valid + n // 2)
                shares = groups.share[first:self.start]
                self.earlier[memory, guard] = shares.max() if shares.size else 0.0

    def current(self):
        return self.share >= LEVEL

    def rejected(self, candidate):
        fraction, memory, guard = candidate
        return (self.share >= LEVEL or self.earlier[memory, guard] >= LEVEL
                or self.dc_part >= fraction)

    def overlaps(self, others):
        return any(o.start < self.end and self.start < o.end for o in others)


def kept(runs, candidate=None):
    if candidate is None:
        return sum(not run.current() for run in runs)
    return sum(not run.rejected(candidate) for run in runs)


def rejected(runs, candidate=None):
    if candidate is None:
        return sum(run is None or run.current() for run in runs)
    return sum(run is None or run.rejected(candidate) for run in runs)


# -----------------------------------------------------------------------------
# Cases with a DC change and no preamble
# -----------------------------------------------------------------------------
class Caused:
    """Runs that no run on the same noise without the offset overlaps."""

    def __init__(self):
        self.runs = {ta: [] for ta in THRESHOLDS}
        self.alone = {ta: 0 for ta in THRESHOLDS}

    def add(self, y, twin, n):
        with_offset, without = Groups(y, n), Groups(twin, n)
        for ta in THRESHOLDS:
            quiet = without.runs(ta)
            self.runs[ta] += [run for run in with_offset.runs(ta) if not run.overlaps(quiet)]
            self.alone[ta] += len(quiet)


def pulse_cases(seed, sizes, antennas_list, repeats=1):
    rng = np.random.default_rng(seed)
    caused = Caused()
    for _ in range(repeats):
        for n in sizes:
            for antennas in antennas_list:
                for rms in (150.0, 300.0, 600.0):
                    for amplitude in (0.02, 0.03, 0.05, 0.1, 0.3):
                        draw = int(rng.integers(1 << 31))
                        y = study.pulses(np.random.default_rng(draw), n, antennas, rms,
                                         amplitude)
                        twin = study.pulses(np.random.default_rng(draw), n, antennas, rms, 0.0)
                        caused.add(study.remove(y, n), study.remove(twin, n), n)
    return caused


def slow_cases(seed, repeats=1):
    rng = np.random.default_rng(seed)
    caused = Caused()
    for _ in range(repeats):
        for kind in ("rise", "ramp", "double"):
            for n in (256, 1024):
                for antennas in (1, 2):
                    for rms in (150.0, 300.0):
                        for amplitude in (0.05, 0.1, 0.3):
                            draw = int(rng.integers(1 << 31))
                            y = study.slow_changes(np.random.default_rng(draw), n, antennas,
                                                   rms, amplitude, kind)
                            twin = study.slow_changes(np.random.default_rng(draw), n, antennas,
                                                      rms, 0.0, kind)
                            caused.add(study.remove(y, n), study.remove(twin, n), n)
    return caused


# -----------------------------------------------------------------------------
# Cases with preambles
# -----------------------------------------------------------------------------
def preamble_stream(rng, n, l, antennas, snr_db, cfo, common, k_data=3):
    """Two frames after two data symbols and static offsets of 4 %. Each
    antenna has its own phase, or its own channel where L is 32 or more and
    N at most 1,024, unless common is set."""
    paths = None
    if n <= 1024 and l >= 32:
        paths = [channel.exponential_pdp(rng, max(2, l), l / 4).impulse()
                 for _ in range(1 if common else antennas)]
    elif common:
        paths = [np.array([np.exp(2j * np.pi * rng.random())])]
    if paths is not None and common:
        paths = paths * antennas
    out_i, out_q, t0s = am.make_stream(n, l, k_data, 2, 2 * n, rng, snr_db, cfo, antennas,
                                       head=2, paths=paths)
    x = (out_i + 1j * out_q).T
    x += (0.04 * study.FULL_SCALE * np.exp(2j * np.pi * rng.random(antennas)))[:, None]
    return x, t0s


def genuine(runs, t0, n, l):
    """The run that holds the middle of the preamble's plateau, if any."""
    middle = t0 + n // 2 - 1 + l // 2
    return next((run for run in runs if run.start <= middle < run.end), None)


def preamble_cases(seed, sizes, snrs, antennas_list, ta, repeats=1):
    rng = np.random.default_rng(seed)
    runs = []
    for _ in range(repeats):
        for n in sizes:
            for l in (8, n // 8, n // 4):
                for snr in snrs:
                    for cfo in (-0.9, -0.6, 0.0, 0.45, 0.9):
                        for antennas in antennas_list:
                            for common in (False, True):
                                x, t0s = preamble_stream(rng, n, l, antennas, snr, cfo, common)
                                found = Groups(study.remove(x, n), n).runs(ta)
                                runs += [genuine(found, t0, n, l) for t0 in t0s]
    return runs


def relock_case(rng, n, l, antennas, snr, size):
    """An offset step of antenna 0 while locked at the programmed gear, then a
    loss of lock at the end of the check window of preamble 0 with K 1. The
    search gear takes over at the loss, the metric is valid N/2 + 16 groups
    after it, and the run of preamble 1 is returned."""
    x, t0s = preamble_stream(rng, n, l, antennas, snr, 0.3, False, k_data=1)
    static = x[:, :2 * n].mean(axis=1)
    x[0] += size * INPUT_RMS * np.exp(2j * np.pi * rng.random())
    lost = t0s[0] + n - 1 + l + n // 16
    gears = np.where(np.arange(x.shape[1]) < lost, LOCKED_GEAR, study.SEARCH_GEAR)
    settled = x - static[:, None]
    y = settled - study.lowpass(settled, gears + int(np.log2(n)) - 8)
    groups = Groups(y, n, first_valid=lost + n // 2 + 15)
    return genuine(groups.runs(0.25), t0s[1], n, l)


def relock_cases(seed, repeats):
    rng = np.random.default_rng(seed)
    runs = {size: [] for size in STEP_SIZES}
    for _ in range(repeats):
        for size in STEP_SIZES:
            for n in (256, 1024):
                for l in (8, n // 4):
                    for antennas in (1, 2):
                        for snr in (5, 30):
                            runs[size].append(relock_case(rng, n, l, antennas, snr, size))
    return runs


def search_step_leads(seed, candidate):
    """Lead of a step before a preamble, in FFT lengths, up to which the
    preamble run is rejected, by the share alone and by the rule."""
    rng = np.random.default_rng(seed)
    leads = np.arange(-0.5, 3.01, 0.25)
    print("   step in search before the preamble, 2 antennas, L N/8, CFO 0.3 subcarrier,")
    print("   largest lead in FFT lengths at which a preamble run was rejected")
    print("   (share alone / rule, 4 realizations per lead, - for none)")
    for n in (256, 1024):
        for snr in (5, 30):
            line = f"      N {n:4d} {snr:2d} dB:"
            for size in (1.0, 2.0, 4.0):
                worst = [None, None]
                for lead in leads:
                    for _ in range(4):
                        x, t0s = preamble_stream(rng, n, n // 8, 2, snr, 0.3, False)
                        x[0, t0s[0] - int(lead * n):] += (size * INPUT_RMS
                                                          * np.exp(2j * np.pi * rng.random()))
                        run = genuine(Groups(study.remove(x, n), n).runs(0.25), t0s[0], n,
                                      n // 8)
                        if run is None or run.current():
                            worst[0] = lead
                        if run is None or run.rejected(candidate):
                            worst[1] = lead
                text = "/".join("-" if v is None else f"{v:.2f}" for v in worst)
                line += f"  step {size:.0f} rms {text:>11}"
            print(line)


# -----------------------------------------------------------------------------
# Calibration
# -----------------------------------------------------------------------------
def calibration():
    pulses = pulse_cases(CALIBRATION_SEED, (256, 512, 1024), (1, 2, 4), repeats=2)
    large = pulse_cases(CALIBRATION_SEED + 1, (2048,), (1, 2, 4))
    for ta in THRESHOLDS:
        pulses.runs[ta] += large.runs[ta]
        pulses.alone[ta] += large.alone[ta]
    slow = slow_cases(CALIBRATION_SEED + 2, repeats=2)
    preambles = preamble_cases(CALIBRATION_SEED + 3, (256, 512, 1024, 2048, 4096), (5, 10, 30),
                               (1, 2, 4), 0.1353)
    relocks = relock_cases(CALIBRATION_SEED + 4, 2)

    print("1. Calibration")
    print("   runs caused by the DC change (pulses + slow changes) and runs on the same")
    print("   noise alone, per threshold:")
    for ta in THRESHOLDS:
        print(f"      Ta {ta:<6}: {len(pulses.runs[ta])} + {len(slow.runs[ta])} caused, "
              f"{pulses.alone[ta]} + {slow.alone[ta]} on noise alone")
    found = [run for run in preambles if run is not None]
    passed = [run for run in found if not run.current()]
    largest = max(run.dc_part for run in passed)
    print(f"   {len(preambles)} preambles at Ta 0.1353, {len(preambles) - len(found)} without a "
          f"run, {len(found) - len(passed)} rejected by the share alone, largest DC part of "
          f"a reference group passed {largest:.3f}")
    print("   runs kept at Ta 0.1353, 0.15, 0.2, 0.25 (pulses + slow changes), preambles")
    print("   rejected, and relocks rejected after steps of " +
          ", ".join(f"{size:.0f}" for size in STEP_SIZES) + " rms:")

    def row(candidate):
        text = "".join(f" {kept(pulses.runs[ta], candidate):3d} + "
                       f"{kept(slow.runs[ta], candidate):2d}" for ta in THRESHOLDS)
        relock = " ".join(f"{rejected(relocks[size], candidate):2d}" for size in STEP_SIZES)
        return f"{text}   {rejected(preambles, candidate):2d}   {relock}"

    print(f"      {'share alone':<20}  {row(None)}")
    base_preambles = rejected(preambles)
    limited = [size for size in STEP_SIZES if size <= RELOCK_LIMIT]
    base_relocks = [rejected(relocks[size]) for size in limited]
    choices = []
    for candidate in candidates():
        print(f"      {label(candidate)}  {row(candidate)}")
        total = sum(kept(pulses.runs[ta], candidate) + kept(slow.runs[ta], candidate)
                    for ta in THRESHOLDS)
        if (rejected(preambles, candidate) == base_preambles
                and [rejected(relocks[size], candidate) for size in limited] == base_relocks
                and 10 * np.log10(candidate[0] / largest) >= MARGIN_DB):
            choices.append((total, candidate[2], candidate[1], -candidate[0], candidate))
    choice = min(choices)[-1]
    print(f"   chosen {label(choice).strip()}: no preamble rejected beyond the share alone, nor a")
    print(f"   relock after steps up to {RELOCK_LIMIT:.0f} rms, F "
          f"{10 * np.log10(choice[0] / largest):.1f} dB above the largest preamble DC part, fewest")
    print(f"   runs kept ({min(choices)[0]} over the four thresholds), then no guard, shorter M "
          f"and larger F")
    return choice


# -----------------------------------------------------------------------------
# Target
# -----------------------------------------------------------------------------
def target(candidate):
    print(f"2. Target, held-out realizations, {label(candidate).strip()}")
    rng = np.random.default_rng(TARGET_SEED)
    print("   13 pulses of 5 % in 300 LSB rms, runs without a test / kept by the share /")
    print("   kept by the rule:")
    for n in (256, 512):
        for antennas in (2, 4):
            draw = int(rng.integers(1 << 31))
            groups = Groups(study.remove(study.pulses(np.random.default_rng(draw), n, antennas,
                                                      300.0, 0.05), n), n)
            line = f"      N {n} {antennas} antennas:"
            for ta in THRESHOLDS:
                runs = groups.runs(ta)
                line += f"  Ta {ta} {len(runs)}/{kept(runs)}/{kept(runs, candidate)}"
            print(line)
    pulses = pulse_cases(TARGET_SEED + 1, (256, 512, 1024, 2048, 4096), (1, 2, 3, 4))
    slow = slow_cases(TARGET_SEED + 2)
    print("   pulses (N 256 to 4,096, 1 to 4 antennas) and slow changes, runs caused /")
    print("   kept by the share / kept by the rule, and runs on the same noise alone:")
    for ta in THRESHOLDS:
        print(f"      Ta {ta:<6}: pulses {len(pulses.runs[ta])}/{kept(pulses.runs[ta])}/"
              f"{kept(pulses.runs[ta], candidate)} ({pulses.alone[ta]} alone), slow changes "
              f"{len(slow.runs[ta])}/{kept(slow.runs[ta])}/{kept(slow.runs[ta], candidate)} "
              f"({slow.alone[ta]} alone)")
    for ta in (0.25, 0.1353):
        preambles = preamble_cases(TARGET_SEED + 3, (256, 512, 1024, 2048, 4096), (5,),
                                   (1, 2, 3, 4), ta, repeats=2)
        missing = sum(run is None for run in preambles)
        by_share, by_rule = rejected(preambles) - missing, rejected(preambles, candidate) - missing
        print(f"   preambles at 5 dB, Ta {ta}: {len(preambles)}, {missing} without a run, "
              f"{by_share} rejected by the share, {by_rule} by the rule, {by_rule - by_share} "
              f"misses added")
    relocks = relock_cases(TARGET_SEED + 4, 2)
    print("   relock at K 1 after a step in lock, rejected by the share / by the rule: " +
          ", ".join(f"{size:.0f} rms {rejected(relocks[size])}/{rejected(relocks[size], candidate)}"
                    f" of {len(relocks[size])}" for size in STEP_SIZES))
    search_step_leads(TARGET_SEED + 5, candidate)


if __name__ == "__main__":
    target(calibration())
