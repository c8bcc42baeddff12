# =============================================================================
# isi_rule_study.py : ISI-end rules on held-out channel realizations
# =============================================================================
"""Delay-spread figure of several ISI-end rules of the relative threshold
test, at several levels, on the conditions of the target run, for seeds other
than the one of the target run. The same seeds are run at 5 dB and 30 dB, and
the worked case and a two-path echo are run at 15 dB and 30 dB."""

import argparse
import multiprocessing
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parents[1] / "model")]

from vzmodel import sbc as model  # noqa: E402
import sbc_stim as stim  # noqa: E402

SEEDS = range(1000, 1100)
# data symbols per preamble (K + 1 with the default K of 16)
FRAME = 17
N, L, B, SYMBOLS, AVG, LEVEL_DB = 1024, 256, 16, 256, 4, -13.0
T2_ABSOLUTE = 58982

# relative levels T_rel^2 (Q0.16) of the sweep, with the levels matched to a
# residual of 5 % at the first sample (61818) and at the centre (58394)
LEVELS = [54395, 55706, 57016, 57672, 58327, 58394, 58982, 59638, 60293, 60948, 61604,
          61818, 62259, 62915, 63570, 64225, 64880]
RULES = ("first", "confirmed", "blends", "banks", "centre", "centre blends")


# -----------------------------------------------------------------------------
# Matched level
# -----------------------------------------------------------------------------
def matched_level(at=0, trms=12.0, residual=0.05):
    """Squared coefficient, relative to the ISI-free plateau, of a subblock
    whose sample at index at holds the given residual ISI power on an
    exponential decay."""
    u = np.arange(B) - at
    mean_residual = residual * np.mean(np.exp(-u / trms))
    return (1.0 - mean_residual) ** 2


# -----------------------------------------------------------------------------
# Rules on the sums of one region
# -----------------------------------------------------------------------------
class Positions:
    """Tests of one region's positions at one level, each formed once."""

    def __init__(self, sums, level, ref):
        self.sums = sums
        self.level = level
        self.ref = ref
        self.coef = [model.coefficient(s) for s in sums]
        self.above = [model.test_level(n, d, level, ref) for n, d in self.coef]
        self.near = [model.test_level(n, d, model.guard_level(level), ref)
                     for n, d in self.coef]

    def passes(self, triple):
        return model.test_level(*model.coefficient(triple), self.level, self.ref)

    def confirmed(self, j):
        if not (1 <= j <= len(self.sums) - 2 and self.above[j]):
            return False
        s = self.sums
        left = s[j - 1] if self.near[j - 1] else s[j]
        right = s[j + 1] if self.near[j + 1] else s[j]
        return self.passes(tuple(a + b + c for a, b, c in zip(left, s[j], right)))

    def first_confirmed(self, parity=None):
        for j in range(1, len(self.sums) - 1):
            if (parity is None or j % 2 == parity) and self.confirmed(j):
                return j
        return len(self.sums)


def isi_end(rule, pos, offsets, last):
    """ISI end of a region with at least one position above the threshold."""
    count = len(pos.sums)
    if rule == "first":
        return offsets[pos.above.index(True)]
    k = pos.first_confirmed()
    if rule == "confirmed":
        return offsets[min(k, last)]
    if rule in ("blends", "centre blends"):
        j = min(k, last)
        shift = 0 if rule == "blends" else B // 2
        if j >= 1:
            # blends of the straddling pair at offsets B/8, B/4 and 3B/8
            for q in (1, 2, 3):
                blend = tuple((4 - q) * a + q * b for a, b in zip(pos.sums[j - 1], pos.sums[j]))
                if pos.passes(blend):
                    return min(offsets[j - 1] + q * B // 8 + shift, offsets[last])
        return min(offsets[j] + shift, offsets[last])
    if rule == "centre":
        return min(offsets[min(k, last)] + B // 2, offsets[last])
    if rule == "banks":
        even, odd = pos.first_confirmed(0), pos.first_confirmed(1)
        if even < count and odd < count:
            end = (offsets[even] + offsets[odd]) // 2
        else:
            end = offsets[min(even, odd, count - 1)]
        return min(end, offsets[last])
    raise ValueError(rule)


def spread(rule, sums, level, ref, offsets):
    if ref is not None and model.below_floor(ref):
        return L, True
    pos = Positions(sums, level, ref)
    if not any(pos.above):
        return L, True
    hits = [j for j, a in enumerate(pos.above) if a]
    end = offsets[hits[-1]] + B
    return model.delay_spread(isi_end(rule, pos, offsets, hits[-1]), end, L), False


# -----------------------------------------------------------------------------
# One channel realization
# -----------------------------------------------------------------------------
def regions(rng, channel, symbols, snr_db, seed):
    """Sums, reference and offsets of every region from the fourth on. A
    preamble precedes every FRAME symbols, and its plateau reference applies
    to them; the preambles have noise of their own."""
    st = stim.build_stream(rng, [(N, L)] * symbols, 1, channel, snr_db)
    refs = stim.preamble_references(np.random.default_rng([seed, 1]), channel, snr_db, N, L,
                                    -(-symbols // FRAME))
    plan = stim.Plan(st, t0=0, num_ant=1)
    for s in range(symbols):
        plan.region(s, B, seq=s)
    sbc = model.Sbc(1, 11)
    out = []
    for k, r in enumerate(plan.regions):
        sbc.take_reference(refs[k // FRAME])
        new, sums = sbc.averaged(plan.model_stream(), r, AVG, 1)
        e = sbc.evaluate(r, new, sums, T2_ABSOLUTE, AVG, mode=1)
        out.append((sums, e.ref, e.offsets))
    return out[3:]


def figures(rows, levels):
    """Delay spread of every rule and level, and of today's absolute test."""
    result = {("absolute", T2_ABSOLUTE): [spread("confirmed", s, T2_ABSOLUTE, None, o)
                                          for s, _, o in rows]}
    for level in levels:
        for rule in RULES:
            result[(rule, level)] = [spread(rule, s, level, ref, o) for s, ref, o in rows]
    return result


def realization(job):
    seed, snr_db = job
    rng = np.random.default_rng(seed)
    channel = stim.exponential(rng)
    d_ref = channel.residual_delay(LEVEL_DB)
    rows = regions(rng, channel, SYMBOLS, snr_db, seed)
    return {key: (np.array([d for d, _ in v]) - d_ref, np.array([n for _, n in v]))
            for key, v in figures(rows, LEVELS).items()}


def fixed_channel(job):
    name, snr_db = job
    if name == "worked":
        channel = stim.paths([0, 64, 128], [0, -3, -3])
    else:
        channel = stim.paths([0, 87], [0, 0])
    d_ref = channel.residual_delay(LEVEL_DB)
    rows = sum((regions(np.random.default_rng(seed), channel, 30, snr_db, seed)
                for seed in range(7, 10)), [])
    return {key: (np.array([d for d, _ in v]), d_ref)
            for key, v in figures(rows, LEVELS).items()}


# -----------------------------------------------------------------------------
# Tables
# -----------------------------------------------------------------------------
def table(runs, title):
    print(f"\n{title}")
    print(f"{'rule':13s} {'T2':>6s} {'mean %':>7s} {'median %':>9s} {'>= 95 %':>8s} "
          f"{'below %':>8s} {'above %':>8s} {'noisi %':>8s} {'lowest':>7s}")
    for key in runs[0]:
        rule, level = key
        error = [run[key][0] for run in runs]
        noisi = np.concatenate([run[key][1] for run in runs])
        in_range = np.array([100 * np.mean((e >= 0) & (e <= B)) for e in error])
        every = np.concatenate(error)
        print(f"{rule:13s} {level:6d} {in_range.mean():7.1f} {np.median(in_range):9.1f} "
              f"{np.sum(in_range >= 95):8d} {100 * np.mean(every < 0):8.2f} "
              f"{100 * np.mean(every > B):8.2f} {100 * noisi.mean():8.2f} {every.min():7d}", flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--snr", type=float, nargs="+", default=[15.0, 5.0, 30.0])
    parser.add_argument("--seeds", type=int, default=len(SEEDS))
    args = parser.parse_args()
    for at in (0, B // 2):
        level = matched_level(at)
        print(f"level matched to 5 % at sample {at}: {level:.4f} ({round(level * 65536)})")
    seeds = SEEDS[:args.seeds]
    with multiprocessing.Pool(2) as pool:
        for snr_db in args.snr:
            runs = pool.map(realization, [(seed, snr_db) for seed in seeds])
            table(runs, f"{len(runs)} realizations, seeds {seeds[0]} to {seeds[-1]}, "
                        f"{snr_db:.0f} dB, {SYMBOLS - 3} estimates each")
        for name in ("worked", "echo 87"):
            for snr_db in (15.0, 30.0):
                res = fixed_channel((name, snr_db))
                print(f"\n{name} at {snr_db:.0f} dB, 81 estimates: delay spread per rule")
                for key, (d, d_ref) in res.items():
                    values, counts = np.unique(d, return_counts=True)
                    print(f"  {key[0]:13s} {key[1]:6d} D_ref {d_ref}, below {np.sum(d < d_ref):2d}: "
                          f"{dict(zip(values.tolist(), counts.tolist()))}")


if __name__ == "__main__":
    main()
