# =============================================================================
# check_position_study.py : lost-schedule rule of the preamble check
# =============================================================================
"""Position of every preamble check against the schedule, on held-out locks.

A lock is a run of frames at K 1 through one channel realization. Each check
after the first preamble is timed by the group of the largest coefficient in
the above-threshold run that holds the check window's reference, and is set
against a legal schedule and against schedules far from the prefix. The
margins of the rule are chosen on the calibration seeds and then measured on
the evaluation seeds. Model only, no simulator.
"""

import argparse
import multiprocessing
import os
import pickle
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import acq_model as am  # noqa: E402
from vzmodel import channel, tx  # noqa: E402

SEED_CAL = 110000
SEED_EVAL = 120000
SEED_REVIEW = 130000
TA = 0x4000
PLATEAU = 16
ISSUE_LEAD = 72
CHECKS = 16
SPARE = 6
FULL_SCALE = 1 << 15
NS = (256, 512, 1024, 2048, 4096)
SNRS = (5, 7, 10, 13, 16, 20, 30, None)
LOST_EXTRA = (1, 8, 24, 40)
LEVELS = (0.0, 0.75, 0.875)
LEVEL = 0.75
LOL_COUNT = 3
MISS = "miss"


# -----------------------------------------------------------------------------
# Locks
# -----------------------------------------------------------------------------
def draw_lock(rng, n, snr, dc_share=0.25):
    prefixes = sorted({8, 16, 32, n // 16, n // 8, n // 4})
    l = int(rng.choice(prefixes))
    b = int(rng.choice([b for b in tx.B_VALUES if b <= l]))
    cfg = tx.Config(n=n, l=l, b=b, d=int(rng.choice(tx.D_VALUES)), bits=2, k=1)
    ants = int(rng.integers(1, 5))
    kind = str(rng.choice(["flat", "two", "exp"], p=[0.4, 0.3, 0.3]))
    if kind == "flat":
        paths = [channel.flat() for _ in range(ants)]
    elif kind == "two":
        paths = channel.two_path(rng, ants)
    else:
        count = min(channel.PATHS, min(l, 128) - 1)
        paths = [channel.exponential_pdp(rng, min(l, 128), max(1.0, l / 8.0), paths=count)
                 for _ in range(ants)]
    drift = 0.0
    if rng.random() < 0.5:
        drift = float(rng.uniform(-1, 1) * min(400e-6, 0.5 / (n + l)))
    dc = None
    if rng.random() < dc_share:
        dc = dict(level=float(rng.choice([0.01, 0.02, 0.05, 0.1])),
                  gear=int(rng.choice([6, 8, 10, 14])),
                  every=bool(rng.random() < 0.5), at=float(rng.random()))
    return dict(cfg=cfg, ants=ants, kind=kind, paths=paths, snr=snr, drift=drift,
                cfo=float(rng.uniform(-0.9, 0.9)) / n, dc=dc,
                legal=int(rng.integers(-(b // 2), b // 2 + 1)))


def received(lock, seed, frames):
    """Quantized groups (groups x antennas) and the received preamble starts."""
    cfg = lock["cfg"]
    samples, symbols = tx.Transmitter(seed).frames([cfg] * frames)
    link = channel.Link(lock["paths"], snr_db=lock["snr"], cfo=lock["cfo"], drift=lock["drift"],
                        seed=seed)
    rows = link.apply(samples)
    dc = lock["dc"]
    if dc is not None:
        # residual of an offset step at a fixed gear of the removal
        first = int(dc["at"] * rows.shape[1])
        decay = 1.0 - 2.0 ** -(dc["gear"] + cfg.n_code)
        t = np.arange(rows.shape[1] - first)
        phase = np.exp(2j * np.pi * np.random.default_rng(seed + 7).random())
        residual = dc["level"] * FULL_SCALE * phase * decay ** t
        for a in range(rows.shape[0]) if dc["every"] else [0]:
            rows[a, first:] += residual
    starts = [s.start / (1 + lock["drift"]) for s in symbols if s.is_preamble]
    i, q = tx.quantize(rows)
    return i.T.copy(), q.T.copy(), starts


# -----------------------------------------------------------------------------
# Metric, runs and checks
# -----------------------------------------------------------------------------
def shifted(x, lag):
    out = np.zeros_like(x)
    out[lag:] = x[:x.shape[0] - lag]
    return out


def groups(out_i, out_q, n):
    """Threshold decision, coefficient a/b, DC flag and run of every group.
    The coefficient is compared in floating point, not on the mantissa pairs."""
    half = n // 2
    taps = (out_i, out_q, shifted(out_i, half), shifted(out_q, half), shifted(out_i, n),
            shifted(out_q, n))
    pr, pi, r, valid = am.tap_sums(*taps, [0], [n])
    above, prm, pim = am.metric(pr, pi, r, TA)
    above &= valid
    rm = r >> np.maximum(0, am.bitlen(r) - am.NORM_W)
    coef = np.where(rm > 0, (prm.astype(float) ** 2 + pim.astype(float) ** 2)
                    / np.maximum(rm.astype(float), 1.0) ** 2, 0.0)
    dc = am.dc_flag(r, am.tap_dc_sums(*taps, [0], [n]), np.full(r.size, n))
    edges = np.flatnonzero(np.diff(np.concatenate([[0], above.astype(np.int8), [0]])))
    starts, ends = edges[::2], edges[1::2] - 1
    run_of = np.full(above.size, -1)
    dc_count = np.concatenate([[0], np.cumsum(dc & above)])
    dc_run = dc_count[ends + 1] > dc_count[starts]
    for j, (s, e) in enumerate(zip(starts, ends)):
        run_of[s:e + 1] = j
    return dict(above=above, valid=valid, coef=coef, starts=starts, ends=ends, run_of=run_of,
                dc_run=dc_run)


def check(g, cfg, sched):
    """Check of a preamble scheduled at sched: MISS, None when confirmed but
    not timed, else (x, midpoint x, coefficient), x from the group of the
    largest coefficient of the run and the coefficient of that group, the
    midpoint from the run bounds as search times a run."""
    n, l = cfg.n, cfg.l
    lo = max(sched + n - 1 - n // 16, 0)
    hi = min(sched + n - 1 + l + n // 16, g["above"].size - 1)
    hits = lo + np.flatnonzero(g["above"][lo:hi + 1])
    if hits.size == 0 or not np.any(hits - g["starts"][g["run_of"][hits]] + 1 >= PLATEAU):
        return MISS
    ref = int(hits[np.argmax(g["coef"][hits])])
    run = g["run_of"][ref]
    s, e = int(g["starts"][run]), int(g["ends"][run])
    next_arm = sched + (cfg.k + 1) * (n + l) - ISSUE_LEAD
    if e - s + 1 > 2 * n or s == 0 or not g["valid"][s - 1] or g["dc_run"][run] or e >= next_arm:
        return None
    peak = s + int(np.argmax(g["coef"][s:e + 1]))
    return (peak - (n - 1) - l // 2 - sched, s + (e - s) // 2 - (n - 1) - l // 2 - sched,
            float(g["coef"][peak]))


def lost_offsets(cfg):
    """Schedule offsets beyond L + B, up to the reach of a first region."""
    reach = cfg.n // 16 + cfg.l + 2 * cfg.b
    mags = sorted({cfg.l + cfg.b + j for j in LOST_EXTRA} | {reach})
    return [s * m for m in mags for s in (1, -1)]


def run_lock(job):
    """Outcomes of the checks of one lock: {schedule offset: [outcome, ...]}."""
    lock, seed = job
    cfg = lock["cfg"]
    out_i, out_q, starts = received(lock, seed, CHECKS + SPARE + 2)
    g = groups(out_i, out_q, cfg.n)
    offsets = [lock["legal"]] + lost_offsets(cfg)
    return {d: [check(g, cfg, int(round(t0)) + d) for t0 in starts[1:CHECKS + SPARE + 1]]
            for d in offsets}


def collect(seed_base, per_cell, jobs, label, cache=None):
    if cache and os.path.exists(cache):
        with open(cache, "rb") as f:
            return pickle.load(f)
    draws = []
    seed = seed_base
    for n in NS:
        for snr in SNRS:
            for _ in range(per_cell):
                seed += 1
                draws.append((draw_lock(np.random.default_rng(seed), n, snr), seed))
    begin = time.time()
    with multiprocessing.Pool(jobs) as pool:
        outs = pool.map(run_lock, draws, chunksize=1)
    print(f"# {label}: {len(draws)} locks in {time.time() - begin:.0f} s", flush=True)
    records = [dict(lock=lock, out=out) for (lock, _), out in zip(draws, outs)]
    if cache:
        with open(cache, "wb") as f:
            pickle.dump(records, f)
    return records


# -----------------------------------------------------------------------------
# Rule
# -----------------------------------------------------------------------------
def bound(cfg):
    return cfg.l // 2 + cfg.b // 2


def margin(excess):
    """Twice the largest excess over the bound, at least 8, in steps of 8."""
    return max(8, int(8 * np.ceil(2 * max(0.0, excess) / 8.0)))


def timed(o):
    return isinstance(o, tuple)


def block_mean(outcomes):
    """Mean of the first CHECKS timed positions and the check that completes
    them, or (None, None) when the lock has fewer."""
    xs = [(j, o[0]) for j, o in enumerate(outcomes) if timed(o)][:CHECKS]
    if len(xs) < CHECKS:
        return None, None
    return sum(x for _, x in xs) / CHECKS, xs[-1][0] + 1


def single(o, cfg, x1, level=LEVEL):
    return timed(o) and o[2] >= level and abs(o[0]) > bound(cfg) + x1


def drop_at(outcomes, cfg, x1, xa, level=LEVEL):
    """Check (from 1) at which the rule drops the lock, or None."""
    mean, last = block_mean(outcomes)
    block = last if mean is not None and abs(mean) > bound(cfg) + xa else None
    for j, o in enumerate(outcomes):
        if block is not None and j + 1 == block:
            return block
        if single(o, cfg, x1, level):
            return j + 1
    return None


def missed_drop(outcomes):
    """LOL_COUNT missed checks in a row, which drop the lock already."""
    row = 0
    for o in outcomes:
        row = row + 1 if o == MISS else 0
        if row >= LOL_COUNT:
            return True
    return False


def calibrate(records):
    """Margins X1 for each level of the peak coefficient and XA, and the
    share of lost locks that each level drops at the first check."""
    rows = [(rec["lock"]["cfg"], rec["lock"]["snr"], o) for rec in records
            for o in rec["out"][rec["lock"]["legal"]] if timed(o)]
    print("\nCalibration, legal schedules: largest excess of one position over L/2 + B/2")
    print("level   checks  " + "  ".join(f"{n:>5}" for n in NS) + "   X1  first")
    margins = {}
    for level in LEVELS:
        sel = [(cfg, o) for cfg, _, o in rows if o[2] >= level]
        worst = {n: max([abs(o[0]) - bound(cfg) for cfg, o in sel if cfg.n == n],
                        default=float("nan")) for n in NS}
        margins[level] = margin(max(abs(o[0]) - bound(cfg) for cfg, o in sel))
        first = total = 0
        for rec in records:
            cfg = rec["lock"]["cfg"]
            for d in lost_offsets(cfg):
                o = rec["out"][d][0]
                total += 1
                first += single(o, cfg, margins[level], level)
        print(f"{level:<7} {len(sel):>6}  " + "  ".join(f"{worst[n]:>5.0f}" for n in NS)
              + f"  {margins[level]:>3}  {100 * first / total:.1f} %")
    snrs = {}
    for cfg, snr, o in rows:
        if o[2] >= LEVEL:
            snrs.setdefault(snr, []).append(abs(o[0]) - bound(cfg))
    print(f"at level {LEVEL} by SNR: " + ", ".join(
        f"{'noiseless' if k is None else f'{k} dB'} {max(v):.0f} ({len(v)})"
        for k, v in snrs.items()))
    block = {n: [] for n in NS}
    for rec in records:
        cfg = rec["lock"]["cfg"]
        mean, _ = block_mean(rec["out"][rec["lock"]["legal"]])
        if mean is not None:
            block[cfg.n].append(abs(mean) - bound(cfg))
    print("block mean of 16, largest excess: " + ", ".join(
        f"N {n} {max(v, default=float('nan')):.1f} ({len(v)})" for n, v in block.items()))
    xa = margin(max(max(v, default=0.0) for v in block.values()))
    print(f"margins: one check X1 = {margins[LEVEL]} at a coefficient of at least {LEVEL}, "
          f"block mean XA = {xa}")
    return margins[LEVEL], xa


# -----------------------------------------------------------------------------
# Evaluation
# -----------------------------------------------------------------------------
def evaluate(records, x1, xa):
    print("\nEvaluation, legal schedules")
    print("N       locks  checks  missed   timed   clean  closest  one check  blocks  block  "
          "dropped")
    for n in NS + (None,):
        sel = [r for r in records if n is None or r["lock"]["cfg"].n == n]
        checks = count_timed = clean = singles = blocks = fires = dropped = missed = 0
        closest = -1e9
        for rec in sel:
            cfg, out = rec["lock"]["cfg"], rec["out"][rec["lock"]["legal"]]
            for o in out:
                checks += 1
                if timed(o):
                    count_timed += 1
                    clean += o[2] >= LEVEL
                    if o[2] >= LEVEL:
                        closest = max(closest, abs(o[0]) - bound(cfg) - x1)
                    singles += single(o, cfg, x1)
            mean, _ = block_mean(out)
            if mean is not None:
                blocks += 1
                closest = max(closest, abs(mean) - bound(cfg) - xa)
                fires += abs(mean) > bound(cfg) + xa
            dropped += drop_at(out, cfg, x1, xa) is not None
            missed += sum(o == MISS for o in out)
        label = "all" if n is None else str(n)
        print(f"{label:<6} {len(sel):>6} {checks:>7} {missed:>7} {count_timed:>7} {clean:>7} "
              f"{closest:>8.0f} {singles:>10} {blocks:>7} {fires:>6} {dropped:>8}")

    print(f"\nEvaluation, lost schedules: locks dropped by the rule at the first check, within "
          f"{CHECKS + SPARE} checks, by missed checks alone, and kept")
    print("SNR         locks   first  within  missed   kept")
    for snr in SNRS:
        tally = [0, 0, 0, 0, 0]
        for rec in [r for r in records if r["lock"]["snr"] == snr]:
            cfg = rec["lock"]["cfg"]
            for d in lost_offsets(cfg):
                j = drop_at(rec["out"][d], cfg, x1, xa)
                lol = missed_drop(rec["out"][d])
                tally[0] += 1
                tally[1] += j == 1
                tally[2] += j is not None
                tally[3] += j is None and lol
                tally[4] += j is None and not lol
        label = "noiseless" if snr is None else f"{snr} dB"
        print(f"{label:<10} {tally[0]:>6} " + " ".join(f"{100 * v / tally[0]:>6.1f}%"
                                                     for v in tally[1:]))

    print("\nLost schedules by distance beyond L + B")
    misses = {}
    for rec in records:
        cfg = rec["lock"]["cfg"]
        reach = cfg.n // 16 + cfg.l + 2 * cfg.b
        for d in lost_offsets(cfg):
            key = "reach" if abs(d) == reach else f"+{abs(d) - cfg.l - cfg.b}"
            tally = misses.setdefault(key, [0, 0, 0, 0])
            j = drop_at(rec["out"][d], cfg, x1, xa)
            tally[0] += 1
            tally[1] += j == 1
            tally[2] += j is None and missed_drop(rec["out"][d])
            tally[3] += j is None and not missed_drop(rec["out"][d])
    for key in sorted(misses, key=lambda k: (k == "reach", len(k), k)):
        total, first, lol, kept = misses[key]
        print(f"  {key:>6}: {total} locks, {first} dropped at the first check, {lol} by missed "
              f"checks alone, {kept} kept")

    print("\nLost schedules kept at 24 or more beyond L + B (first cases)")
    shown = 0
    for rec in records:
        lock = rec["lock"]
        cfg = lock["cfg"]
        for d in lost_offsets(cfg):
            if abs(d) - cfg.l - cfg.b < 24 or drop_at(rec["out"][d], cfg, x1, xa) is not None:
                continue
            if missed_drop(rec["out"][d]) or shown >= 12:
                continue
            shown += 1
            xs = [(o[0], round(o[2], 2)) if timed(o) else o for o in rec["out"][d]]
            print(f"  N {cfg.n} L {cfg.l} B {cfg.b} {lock['snr']} dB {lock['ants']} antennas "
                  f"{lock['kind']} DC {lock['dc'] is not None} offset {d}: {xs}")

    print("\nLegal locks with a DC step in lock")
    sel = [r for r in records if r["lock"]["dc"] is not None]
    untimed = sum(1 for r in sel for o in r["out"][r["lock"]["legal"]] if not timed(o))
    dropped = sum(1 for r in sel
                  if drop_at(r["out"][r["lock"]["legal"]], r["lock"]["cfg"], x1, xa) is not None)
    print(f"  {len(sel)} locks, {untimed} of {(CHECKS + SPARE) * len(sel)} checks missed or "
          f"untimed, {dropped} dropped")

    print("\nLegal checks, position error x + offset on a flat channel at L 8")
    for snr in SNRS:
        errs = np.array([o[0] + r["lock"]["legal"] for r in records
                         if r["lock"]["snr"] == snr and r["lock"]["kind"] == "flat"
                         and r["lock"]["cfg"].l == 8 and r["lock"]["dc"] is None
                         for o in r["out"][r["lock"]["legal"]] if timed(o)])
        if errs.size:
            label = "noiseless" if snr is None else f"{snr} dB"
            print(f"  {label:<10} {errs.size:>5} checks, mean {errs.mean():6.2f}, "
                  f"rms {np.sqrt((errs ** 2).mean()):6.2f}, largest {np.abs(errs).max():4.0f}")


# -----------------------------------------------------------------------------
# Review case and late-step case
# -----------------------------------------------------------------------------
def review_case(checks, snr, x1, xa):
    """N 256, L 8, one antenna, flat: checks beyond N/32 + 8, and locks that
    the rule drops."""
    cfg = tx.Config(n=256, l=8, b=8, d=24, bits=2, k=1)
    beyond = [0, 0]
    count = seen = locks = dropped = 0
    seed = SEED_REVIEW
    while seen < checks:
        seed += 1
        lock = dict(cfg=cfg, paths=[channel.flat()], snr=snr, drift=0.0, cfo=0.0, dc=None)
        out_i, out_q, starts = received(lock, seed, CHECKS + 2)
        g = groups(out_i, out_q, cfg.n)
        outcomes = [check(g, cfg, int(round(t0))) for t0 in starts[1:CHECKS + 1]]
        locks += 1
        dropped += drop_at(outcomes, cfg, x1, xa) is not None
        for o in outcomes:
            seen += 1
            if timed(o):
                count += 1
                beyond[0] += abs(o[0]) > cfg.n // 32 + 8
                beyond[1] += abs(o[1]) > cfg.n // 32 + 8
    print(f"N 256, L 8, one antenna, {snr} dB, flat: {count} of {seen} checks timed, beyond 16 "
          f"{beyond[0]} by the largest coefficient, {beyond[1]} by the run midpoint, "
          f"{dropped} of {locks} locks dropped")


def late_step_case(x1):
    cfg = tx.Config(n=2048, l=8, b=8, d=24, bits=2, k=2)
    for ants in (2, 4):
        lock = dict(cfg=cfg, paths=[channel.flat()] * ants, snr=None, drift=0.0, cfo=0.0,
                    dc=None)
        out_i, out_q, starts = received(lock, 5, 4)
        g = groups(out_i, out_q, cfg.n)
        o = check(g, cfg, int(round(starts[1])) + 56)
        print(f"N 2,048, L 8, B 8, noiseless, {ants} antennas, schedule 56 late: x = "
              f"{o[0] if timed(o) else o} against {bound(cfg) + x1}, coefficient "
              f"{o[2] if timed(o) else None}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--locks", type=int, default=30, help="locks per N and SNR in each set")
    parser.add_argument("--review", type=int, default=3000, help="checks of the review case")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--cache", help="folder that keeps the check outcomes between runs")
    args = parser.parse_args()
    cache = {}
    if args.cache:
        os.makedirs(args.cache, exist_ok=True)
        cache = {name: os.path.join(args.cache, f"{name}_{args.locks}.pickle")
                 for name in ("calibration", "evaluation")}
    x1, xa = calibrate(collect(SEED_CAL, args.locks, args.jobs, "calibration",
                               cache.get("calibration")))
    evaluate(collect(SEED_EVAL, args.locks, args.jobs, "evaluation", cache.get("evaluation")),
             x1, xa)
    print("\nReview case, SNR of the data symbols (the preamble lies 3 dB lower)")
    for snr in (5, 8):
        review_case(args.review, snr, x1, xa)
    late_step_case(x1)


if __name__ == "__main__":
    main()
