# =============================================================================
# noisi_schedule_study.py : schedule moves and loss of lock without ISI-free runs
# =============================================================================
"""Closed loop of the bit-exact correlator model and a symbol-level model of
window control after the lock step, with and without the no-ISI rule
(widened regions, a held prefix end that moves the schedule, and a loss of
lock on a prefix far from the schedule). Constants are chosen on the
calibration draws and then measured on the evaluation draws and on the
target cases. Model only, no simulator.
"""

import argparse
import itertools
import multiprocessing
import os
import sys
import time
from dataclasses import dataclass

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "sbc"))
from vzmodel import channel, tx  # noqa: E402
from vzmodel import sbc as model  # noqa: E402
import sbc_stim as stim  # noqa: E402

SEED_CAL = 310000
SEED_EVAL = 320000
SEED_TARGET = 330000
MODE, T2 = stim.default_programming()
AVG = 4
BACKOFF = 8
HYST = 2
PAD = 64
LOG2_NMAX = {"small": 11, "large": 12}

# closed-loop candidates: (H, R) in units of B/8 and estimates
MOVE_LEVELS = (2, 4)
LOWER_COUNTS = (1, 2, 4)
# post-hoc candidates: guard G in units of B/8, far margin in units of B/2, count
GUARDS = (4, 3, 2, 1)
FAR_MARGINS = (1, 2, 4)
FAR_COUNTS = (1, 2, 3)
REFINE = ("no refined step", "refined step, demodulation held after a stand-in step",
          "refined step, demodulation held after every step")


# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------
@dataclass
class Scenario:
    name: str
    family: str
    cfgs: list
    path: object
    snr: float
    ppm: float
    acq_err: int
    forced: int
    seed: int
    build: str = "small"


def echo(rng, delay, down_db):
    main = np.exp(2j * np.pi * rng.uniform())
    second = main * 10 ** (-down_db / 20) * np.exp(2j * np.pi * rng.uniform())
    taps = np.array([main, second])
    return channel.Multipath(np.array([0, delay]), taps / np.sqrt(np.sum(np.abs(taps) ** 2)))


def config(n, l, b, k, bits=2):
    return tx.Config(n=n, l=l, b=b, d=12, bits=bits, k=k)


def acq_error(rng, n):
    bound = n // 32 + 8
    return int(rng.integers(-bound, bound + 1))


def draw(rng, seed, family):
    """One held-out draw of a family, on seeds that no test and no target
    case uses."""
    snr = [None, 30, 20, 12, 8][int(rng.integers(0, 5))]
    if family == "lost":
        n = int(rng.choice([256, 512, 1024]))
        l, b = [(8, 8), (16, 8), (16, 16), (32, 8)][int(rng.integers(0, 4))]
        k = int(rng.choice([1, 2, 4, 8]))
        frames = max(4, 40 // (k + 1))
        reach = 2 * b + widening(n, l, b, "small")
        size = int(rng.integers(2 * b + 4, reach + 48))
        forced = size if rng.uniform() < 0.5 else -size
        path = channel.flat() if rng.uniform() < 0.5 else echo(rng, int(rng.integers(1, 4)), 8)
        return Scenario(f"lost {seed}", family, [config(n, l, b, k)] * frames, path, snr, 0.0,
                        0, forced, seed)
    if family == "drift":
        l = b = int(rng.choice([8, 16]))
        k = int(rng.choice([8, 12, 16]))
        path = echo(rng, int(rng.integers(1, l // 2)), float(rng.uniform(6, 12)))
        ppm = float(rng.choice([-400, -300, 300, 400]))
        frames = 150 // (k + 1) + 2
        snr = [None, 30, 20][int(rng.integers(0, 3))]
        return Scenario(f"drift {seed}", family, [config(256, l, b, k)] * frames, path, snr, ppm,
                        acq_error(rng, 256), None, seed)
    if family == "short":
        n = int(rng.choice([256, 512]))
        l = int(rng.choice([32, 64]))
        b = 8
        run = b // 2
        path = echo(rng, l - run, float(rng.uniform(4, 9)))
        k = int(rng.choice([2, 3, 4]))
        cfgs = [config(n, l, b, k, 8)] * 3 + [config(2 * n, l, b, k, 8)] * 4
        snr = [None, 40, 30][int(rng.integers(0, 3))]
        return Scenario(f"short {seed}", family, cfgs, path, snr, 0.0, acq_error(rng, n), None,
                        seed)
    if family == "legal":
        kind = int(rng.integers(0, 3))
        n = int(rng.choice([256, 1024]))
        k = int(rng.choice([2, 6, 16]))
        frames = max(4, 60 // (k + 1))
        if kind == 0:
            l = b = 8
            path = channel.flat()
        elif kind == 1:
            l = b = int(rng.choice([8, 16]))
            path = echo(rng, int(rng.integers(1, l // 2)), float(rng.uniform(3, 10)))
        else:
            l, b = int(rng.choice([32, 64])), 8
            path = channel.exponential_pdp(rng, l // 2, 4.0, paths=6)
        snr = [None, 20, 12, 8, 5][int(rng.integers(0, 5))]
        return Scenario(f"legal {seed}", family, [config(n, l, b, k)] * frames, path, snr, 0.0,
                        acq_error(rng, n), None, seed)
    raise ValueError(family)


def draws(base, count):
    out = []
    families = ("lost", "drift", "short", "legal")
    for i in range(count):
        seed = base + i
        out.append(draw(np.random.default_rng(seed), seed, families[i % len(families)]))
    return out


def targets(count):
    """Cases A, B and C of the fault report, count realizations each."""
    out = []
    for i in range(count):
        seed = SEED_TARGET + i
        rng = np.random.default_rng(seed)
        late = int(rng.integers(136, 145))
        out.append(Scenario(f"A {seed}", "lost", [config(2048, 8, 8, 2, 2)] * 10, channel.flat(),
                            None, 0.0, 0, late, seed, "large"))
        cfgs = [config(512, 32, 8, 3, 8)] * 3 + [config(1024, 32, 8, 3, 8)] * 4
        out.append(Scenario(f"B {seed}", "short", cfgs, echo(rng, 28, 6), None, 0.0,
                            acq_error(rng, 512), None, seed, ("small", "large")[i % 2]))
        ppm = 400.0 if i % 2 == 0 else -400.0
        out.append(Scenario(f"C {seed}", "drift", [config(256, 8, 8, 16, 4)] * 9, echo(rng, 3, 8),
                            None, ppm, acq_error(rng, 256), None, seed, ("small", "large")[i % 2]))
    return out


# -----------------------------------------------------------------------------
# Stream
# -----------------------------------------------------------------------------
def stream(scn):
    samples, symbols = tx.Transmitter(scn.seed).frames(scn.cfgs, start=PAD)
    samples = channel.pad(samples, before=PAD, after=4096)
    link = channel.Link([scn.path], snr_db=scn.snr, drift=scn.ppm * 1e-6, seed=scn.seed + 7)
    rows = link.apply(samples)
    i, q = tx.quantize(rows.T)
    refs = {}
    for cfg in scn.cfgs:
        if (cfg.n, cfg.l) not in refs:
            rng = np.random.default_rng([scn.seed, cfg.n])
            snr = 60.0 if scn.snr is None else scn.snr
            refs[(cfg.n, cfg.l)] = stim.preamble_references(rng, scn.path, snr, cfg.n, cfg.l, 1)[0]
    true = [s.start / (1.0 + scn.ppm * 1e-6) for s in symbols]
    return (i, q, 0), symbols, true, refs


def widening(n, l, b, build):
    """Widening of a no-ISI region on each side, a multiple of B/2 that keeps
    the region within the correlator's history."""
    j_max = (1 << LOG2_NMAX[build]) // 16 + 7
    fit = ((j_max + 1) * (b // 2) - l - 4 * b) // 2
    return max(0, min(n // 16, fit) // (b // 2) * (b // 2))


# -----------------------------------------------------------------------------
# Closed loop
# -----------------------------------------------------------------------------
def region(cfg, sched, v, seq, first=False):
    return model.Region(start=sched - 2 * cfg.b - v, end=sched + cfg.l + 2 * cfg.b + v,
                        sched=sched, ncode=cfg.n_code, lcode=cfg.l_code, bcode=cfg.b_code,
                        seq=seq, first=first)


def lock(scn, data, sbc):
    """Lock step from a first region, or the step forced by the scenario."""
    st, symbols, true, refs = data
    first = 1
    step_sym = scn.cfgs[0].k + 1
    cfg = symbols[first].cfg
    sbc.take_reference(refs[(cfg.n, cfg.l)])
    base = int(round(true[first])) + scn.acq_err
    nominal = base + symbols[step_sym].start - symbols[first].start
    if scn.forced is not None:
        return step_sym, int(round(true[step_sym])) + scn.forced, True
    est = sbc.region(st, region(cfg, base, cfg.n // 16, 0, first=True), T2, AVG, 1, MODE)
    stand_in = est.noisi or est.max >= est.end
    end = est.max + cfg.b if stand_in else est.end
    return step_sym, nominal + end - cfg.l, stand_in


def track(scn, data, rule):
    """Symbol-level log after the lock step. rule is None for the design in
    force, else (H, R, refine, jump) with H in units of B/8."""
    st, symbols, true, refs = data
    sbc = model.Sbc(1, LOG2_NMAX[scn.build])
    k0, s0, noisi0 = lock(scn, data, sbc)
    sbc.empty()
    mv = {}
    state = {k0: noisi0, k0 + 1: noisi0}
    sched = {}
    held = {k0: 0, k0 + 1: 0}
    low_count = 0
    low_max = None
    rows = []
    epoch = k0
    prev = None
    w_acc = d_acc = 0
    refine = rule is not None and rule[2] > 0
    part_at = None
    demod_from = None if refine and (noisi0 or rule[2] == 2) else k0
    demod_at = None
    for k in range(k0, len(symbols)):
        cfg = symbols[k].cfg
        noisi = state.get(k, state[max(j for j in state if j <= k)])
        widen = rule is not None and noisi
        v = widening(cfg.n, cfg.l, cfg.b, scn.build) if widen else 0
        key = (cfg.n, cfg.l, cfg.b, v)
        new_epoch = k == k0 or key != prev or k == part_at
        new_cfg = k == k0 or prev is None or key[:3] != prev[:3]
        if new_epoch:
            epoch = k
            if k != part_at:
                mv[k] = 0
            if k + 1 in mv and k + 1 != part_at:
                mv[k + 1] = 0
        prev = key
        if (k == part_at or k == demod_at) and demod_from is None:
            demod_from = k
        sched[k] = s0 if k == k0 else sched[k - 1] + symbols[k].start - symbols[k - 1].start + mv.get(k, 0)
        if k not in held:
            held[k] = held[k - 1] - (mv.get(k, 0) if rule is not None else 0)
        sbc.take_reference(refs[(cfg.n, cfg.l)])
        est = sbc.region(st, region(cfg, sched[k], v, k), T2, AVG, 1, MODE)
        if est.noisi:
            isi, end = est.max + cfg.b // 2, est.max + cfg.b
        else:
            isi, end = est.isi, est.end
        e = end - cfg.l
        u = k - epoch
        used = u >= AVG - 1 and (part_at is None or k >= part_at)
        move = 0
        if used:
            if u == AVG - 1:
                w_acc, d_acc = mv.get(epoch, 0), 0
            else:
                w_acc = w_acc + mv.get(k, 0) - mv.get(k - AVG, 0)
                d_acc = d_acc + AVG * mv.get(k + 1, 0) - w_acc
            x = AVG * e - d_acc

            # held prefix end relative to the schedule of k + 1
            if rule is None:
                base_e = held[k + 1] if k + 1 in held else held[k]
                new_e = max(e, base_e - 1)
            else:
                base_e = held.get(k + 1, held[k] - mv.get(k + 1, 0))
                reading = x // AVG
                if reading >= base_e:
                    new_e, low_count, low_max = reading, 0, None
                else:
                    low_count += 1
                    low_max = reading if low_max is None else max(low_max, reading)
                    new_e = base_e
                    if low_count >= rule[1]:
                        new_e = low_max if rule[3] else base_e - 1
                        low_count, low_max = 0, None

            # refinement of the lock step, taken by the next preamble
            if refine and part_at is None:
                part_at = next((j for j in range(k + 2, len(symbols)) if symbols[j].index == 0),
                               len(symbols))
                level = rule[0] * cfg.b // 8
                mv[part_at] = x // AVG if abs(x // AVG) >= level else 0
                for j in range(k + 2, part_at):
                    mv[j] = 0
                    state[j] = est.noisi
                    held[j] = new_e
                state[part_at] = est.noisi
                held[part_at] = 0
                low_count, low_max = 0, None
            elif part_at is None or k >= part_at:
                # schedule move of k + 2
                if not est.noisi:
                    move = 1 if x > AVG * HYST else -1 if x < -AVG * HYST else 0
                elif rule is not None:
                    level = rule[0] * cfg.b // 8
                    move = 1 if new_e >= level else -1 if new_e <= -level else 0
                if k + 2 < len(symbols):
                    nxt = symbols[k + 2].cfg
                    nxt_v = (widening(nxt.n, nxt.l, nxt.b, scn.build)
                             if rule is not None and est.noisi else 0)
                    if ((nxt.n, nxt.l, nxt.b) != (cfg.n, cfg.l, cfg.b)
                            or (rule is not None and nxt_v != v) or k + 2 == part_at):
                        move = 0
                if k + 2 != part_at:
                    mv[k + 2] = move
                state[k + 2] = est.noisi
                held[k + 2] = new_e - (move if rule is not None else 0)
        rows.append(dict(k=k, frame=symbols[k].frame, index=symbols[k].index, n=cfg.n, l=cfg.l,
                         b=cfg.b, sched=sched[k], true=true[k], noisi_state=noisi, widened=widen,
                         used=used, noisi=est.noisi, e=e, isi=isi, move=mv.get(k, 0),
                         held=held[k], new_cfg=new_cfg or k == part_at, k0=k0,
                         demod=demod_from is not None and k >= demod_from,
                         pending=refine and (part_at is None or k < part_at)))
    return rows


# -----------------------------------------------------------------------------
# Placement and loss of lock from a log
# -----------------------------------------------------------------------------
def far_at(rows, margin, count):
    """Symbol from which the lock is lost, or None."""
    run = 0
    for r in rows:
        if not r["widened"] or r["pending"] or not r["used"]:
            run = 0
            continue
        reach = margin * r["b"] // 2
        far = r["e"] > reach or r["e"] + r["l"] - r["b"] < -reach
        run = run + 1 if far else 0
        if run >= count:
            return r["k"] + 1
    return None


def windows(rows, guard, dmax):
    """Window start of every symbol against its true prefix start."""
    out = []
    spread = None
    w = None
    decided = None
    for r in rows:
        l, b = r["l"], r["b"]
        if r["noisi_state"]:
            g = l + r["held"] - b // 2
            target = l + r["held"] - min(BACKOFF, guard * b // 8)
        else:
            d = spread if spread is not None else 0
            g = min(d + b // 2, (d + l) // 2)
            target = max(l - BACKOFF, g)
        if decided is None or r["k"] < decided:
            target = min(target, max(l - b, g))
        target = min(l, max(0, target))
        if w is None or r["new_cfg"]:
            w = target
        elif target > w:
            w += 1
        elif target < w and r["move"] >= 0:
            w -= 1
        start = r["sched"] + w - r["true"]
        out.append((r["k"], r["frame"], start, dmax <= start + 1e-9 and start <= l + 1e-9))
        if r["used"]:
            if decided is None:
                decided = r["k"] + 2
            if not r["noisi"]:
                e = r["e"]
                spread = min(l, max(0, r["isi"] - min(e, 0)))
    return out


def judge(scn, rows, guard, far):
    """Outcome of one run: windows outside after the first demodulated frame
    and before any loss of lock, and the loss of lock."""
    dmax = scn.path.max_delay
    lost = far_at(rows, *far) if far else None
    demod = [r["frame"] for r in rows if r["demod"]]
    first_frame = demod[0] if demod else rows[-1]["frame"] + 1
    outside = 0
    counted = 0
    for k, frame, start, inside in windows(rows, guard, dmax):
        if frame <= first_frame or (lost is not None and k >= lost):
            continue
        counted += 1
        outside += not inside
    return dict(outside=outside, counted=counted, lost=lost is not None, first=first_frame,
                lost_sym=None if lost is None else lost - rows[0]["k"])


def is_lost_schedule(scn, rows):
    """A schedule that the lock step left further from the prefix than the
    normal region reaches."""
    r = rows[0]
    return abs(r["sched"] - r["true"]) > 2 * r["b"] + r["l"] // 2


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
RULES = [None] + list(itertools.product(MOVE_LEVELS, LOWER_COUNTS, (0, 1, 2), (False, True)))


def one(scn):
    data = stream(scn)
    return scn, {rule: track(scn, data, rule) for rule in RULES}


def run_all(scns, jobs):
    if jobs > 1:
        with multiprocessing.Pool(jobs) as pool:
            return pool.map(one, scns)
    return [one(s) for s in scns]


def score(results, rule, guard, far):
    """Failures per family: lost schedules not dropped, legal locks dropped
    or with windows outside, and windows outside in all."""
    out = {}
    for scn, logs in results:
        rows = logs[rule]
        res = judge(scn, rows, guard, far)
        lost = is_lost_schedule(scn, rows)
        fam = out.setdefault(scn.family, dict(runs=0, failed=0, outside=0, counted=0,
                                              dropped=0, lost=0, dropped_lost=0, late=0))
        fam["runs"] += 1
        fam["late"] += res["first"] - rows[0]["frame"]
        fam["outside"] += res["outside"]
        fam["counted"] += res["counted"]
        fam["dropped"] += res["lost"]
        fam["lost"] += lost
        fam["dropped_lost"] += res["lost"] and lost
        fail = res["outside"] > 0 or (res["lost"] and not lost)
        fam["failed"] += fail
    return out


def total(figures):
    return (sum(f["failed"] for f in figures.values()),
            sum(f["dropped"] - f["dropped_lost"] for f in figures.values()),
            sum(f["outside"] for f in figures.values()),
            sum(f["late"] for f in figures.values()))


def describe(rule, guard, far):
    if rule is None:
        return "design in force (guard B/2, R 1, no move, no widening, no loss of lock)"
    return (f"move at H {rule[0]}B/8, lower after R {rule[1]} "
            f"{'to the latest of them' if rule[3] else 'by one sample'}, "
            f"{REFINE[rule[2]]}, guard {guard}B/8, "
            f"far beyond {far[0]}B/2 on {far[1]} estimates")


def table(title, figures):
    print(title)
    print(f"  {'family':8s} {'runs':>5s} {'failed':>7s} {'outside':>9s} {'windows':>8s} "
          f"{'lost':>5s} {'dropped':>8s} {'of lost':>8s} {'frames late':>12s}")
    for fam in sorted(figures):
        f = figures[fam]
        print(f"  {fam:8s} {f['runs']:5d} {f['failed']:7d} {f['outside']:9d} {f['counted']:8d} "
              f"{f['lost']:5d} {f['dropped']:8d} {f['dropped_lost']:8d} {f['late']:12d}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cal", type=int, default=48)
    parser.add_argument("--eval", type=int, default=48)
    parser.add_argument("--target", type=int, default=12)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    began = time.time()

    print("Pass criteria, fixed before any run:")
    print("  target A: every window after the first demodulated frame inside the ISI-free")
    print("            part of the prefix, or a loss of lock before any window outside")
    print("  target B, C: no window outside after the first demodulated frame, no loss of lock")
    print("  regressions: no lock of the legal or drift draws dropped, and neither family")
    print("            with more failed runs than the design in force")
    print("Selection: regressions first, then failed runs, windows outside, frames of")
    print("  delayed demodulation, drops of locks not lost, then the more cautious constant")
    print(f"Window inside: max path delay <= start <= L against the true prefix start; "
          f"M {AVG}, backoff {BACKOFF}, hysteresis {HYST}, T2 {T2}, mode {MODE}")
    print()

    # selection on the calibration draws
    cal = run_all(draws(SEED_CAL, args.cal), args.jobs)
    base = score(cal, None, 4, None)
    table(f"Calibration draws, seeds {SEED_CAL} to {SEED_CAL + args.cal - 1}, "
          + describe(None, 4, None), base)
    best = None
    for rule in RULES[1:]:
        for guard in GUARDS:
            for far in itertools.product(FAR_MARGINS, FAR_COUNTS):
                figs = score(cal, rule, guard, far)
                worse = any(figs[f]["failed"] > base[f]["failed"] for f in ("legal", "drift"))
                worse = worse or figs["legal"]["dropped"] > 0 or figs["drift"]["dropped"] > 0
                failed, false_drops, outside, late = total(figs)
                key = (worse, failed, outside, late, false_drops, -far[0], -far[1],
                       -guard, -rule[0], rule[1])
                if best is None or key < best[0]:
                    best = (key, rule, guard, far, figs)
    _, rule, guard, far = best[:4]
    table("Calibration draws, chosen: " + describe(rule, guard, far), best[4])
    print()

    # measurement on the evaluation draws and the targets
    ev = run_all(draws(SEED_EVAL, args.eval), args.jobs)
    table(f"Evaluation draws, seeds {SEED_EVAL} to {SEED_EVAL + args.eval - 1}, design in force",
          score(ev, None, 4, None))
    table("Evaluation draws, chosen rule", score(ev, rule, guard, far))
    print()
    tg = run_all(targets(args.target), args.jobs)
    print(f"Target cases, seeds {SEED_TARGET} to {SEED_TARGET + args.target - 1}")
    print(f"  {'case':10s} {'build':6s} {'force':>6s} {'chosen':>40s}")
    passed = {}
    for scn, logs in tg:
        old = judge(scn, logs[None], 4, None)
        new = judge(scn, logs[rule], guard, far)

        def show(res):
            lost = f", lost at +{res['lost_sym']}" if res["lost"] else ""
            return f"{res['outside']}/{res['counted']} outside{lost}"
        print(f"  {scn.name:10s} {scn.build:6s} {show(old):>22s}   {show(new):>30s}")
        case = scn.name.split()[0]
        ok = new["outside"] == 0 and (case == "A" or not new["lost"])
        passed[case] = passed.get(case, 0) + ok
    for case in sorted(passed):
        print(f"  case {case}: {passed[case]} of {args.target} realizations meet the criterion")
    print(f"\n{time.time() - began:.0f} s")


if __name__ == "__main__":
    main()
