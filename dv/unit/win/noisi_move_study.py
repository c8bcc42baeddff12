# =============================================================================
# noisi_move_study.py : lock-step bound and grid-referenced prefix end
# =============================================================================
"""Closed loop of the bit-exact correlator model, with the antennas of the
build, and a symbol-level model of window control from the first region on.
It compares the design in force with the built rules: a lock step beyond
N/32 + 8 + L + 2B set aside once per lock for one more first region, and the
ISI-free move decision taken against the last position end at or before L,
with the ISI-free target kept at or before that end. Seeds, families and
criteria are fixed in this file before its run. Model only, no simulator."""

import argparse
import multiprocessing
import os
import sys
import time
from dataclasses import dataclass

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import noisi_schedule_study as base  # noqa: E402
from noisi_schedule_study import Scenario, config, echo  # noqa: E402
from vzmodel import channel, tx  # noqa: E402
from vzmodel import sbc as model  # noqa: E402
import sbc_stim as stim  # noqa: E402

SEED_DRAWS = 810000
SEED_TARGET = 800000
AVG = 4
BACKOFF = 8
HYST = 2
ANTENNAS = {"small": 2, "large": 4}


@dataclass(frozen=True)
class Rule:
    bound: bool = False      # lock step bound with one more first region
    grid: bool = False       # ISI-free prefix end against the last grid end <= L


FORCE = Rule()
BUILT = Rule(True, True)


def step_bound(cfg):
    return cfg.n // 32 + 8 + cfg.l + 2 * cfg.b


def grid(cfg):
    return cfg.l % (cfg.b // 2)


# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------
def paths(rng, delays, gains_db):
    taps = np.array([10 ** (g / 20) * np.exp(2j * np.pi * rng.uniform()) for g in gains_db])
    return channel.Multipath(np.array(delays), taps / np.sqrt(np.sum(np.abs(taps) ** 2)))


def reconfig(rng):
    """Configuration changes at N 256 and 512, three frames each."""
    shapes = [(256, 32, 8), (256, 8, 8), (256, 32, 32), (512, 32, 32), (512, 88, 32),
              (256, 16, 16), (512, 64, 16), (256, 40, 32), (512, 24, 8), (512, 56, 32)]
    cfgs = []
    for _ in range(int(rng.integers(4, 7))):
        n, l, b = shapes[int(rng.integers(0, len(shapes)))]
        cfgs += [config(n, l, b, int(rng.choice([3, 5, 6])))] * 3
    return cfgs


def draw(rng, seed, family):
    """One draw of a family. The first four families are those of the design
    in force's study, the others hold B 32 with L an odd multiple of 8, late
    echoes and first estimates measured across a delay jump."""
    if family == "reconfig":
        snr = [None, 30, 20][int(rng.integers(0, 3))]
        return Scenario(f"reconfig {seed}", family, reconfig(rng), channel.flat(), snr, 0.0,
                        base.acq_error(rng, 256), None, seed)
    if family == "grid":
        n = int(rng.choice([256, 512, 1024]))
        l = int(rng.choice([40, 56, 88]))
        delay = int(rng.integers(0, l - 32))
        path = channel.flat() if delay == 0 else echo(rng, delay, float(rng.uniform(3, 10)))
        snr = [None, 30, 15][int(rng.integers(0, 3))]
        ppm = float(rng.choice([0.0, -400.0, 400.0])) if n <= 512 else 0.0
        return Scenario(f"grid {seed}", family, [config(n, l, 32, 6)] * 8, path, snr, ppm,
                        base.acq_error(rng, n), None, seed)
    if family == "late echo":
        kind = int(rng.integers(0, 3))
        n = int(rng.choice([256, 1024]))
        if kind == 0:
            l = b = int(rng.choice([8, 16]))
            delays = [0, l // 2, l - 4] if rng.uniform() < 0.5 else [0, int(rng.integers(l // 2, l))]
        elif kind == 1:
            l, b = 64, 8
            delays = [0, int(rng.integers(40, 61))]
        else:
            l, b = 32, 8
            delays = [0, int(rng.integers(24, 31))]
        gains = [-float(rng.uniform(3, 8))] * (len(delays) - 1) + [0.0]
        snr = [None, 20, 13, 8][int(rng.integers(0, 4))]
        return Scenario(f"late echo {seed}", family, [config(n, l, b, 4)] * 8,
                        paths(rng, delays, gains), snr, 0.0, base.acq_error(rng, n), None, seed)
    if family == "jump":
        n = int(rng.choice([1024, 2048, 4096]))
        cfg = config(n, 8, 8, 2)
        jump = int(rng.integers(2 * cfg.b + 8, n // 16))
        return Scenario(f"jump {seed}", family, [cfg] * 8, channel.flat(), None, 0.0,
                        base.acq_error(rng, n), jump, seed, "large")
    return base.draw(rng, seed, family)


FAMILIES = ("drift", "short", "legal", "reconfig", "grid", "late echo", "jump")
LEGAL = ("drift", "legal", "reconfig", "grid", "late echo")


def draws(first, count):
    return [draw(np.random.default_rng(first + i), first + i, FAMILIES[i % len(FAMILIES)])
            for i in range(count)]


def case_d():
    a = config(256, 32, 8, 3, 4)
    b = config(512, 32, 32, 3, 8)
    c = config(512, 88, 32, 3, 8)
    d = config(256, 32, 32, 5, 4)
    e = config(256, 8, 8, 6, 8)
    return [a] * 12 + [b] * 3 + [c] * 3 + [d] * 3 + [e] * 3


def targets(count):
    """Cases A to D of the fault report, count realizations each. Case A's
    first region is read 56 samples late, as across the delay jump of the
    top-level test."""
    out = []
    for i in range(count):
        seed = SEED_TARGET + i
        rng = np.random.default_rng(seed)
        out.append(Scenario(f"A {seed}", "jump", [config(2048, 8, 8, 2, 2)] * 8, channel.flat(),
                            None, 0.0, -int(rng.integers(60, 85)), 56, seed, "large"))
        cfgs = [config(512, 32, 8, 3, 8)] * 3 + [config(1024, 32, 8, 3, 8)] * 4
        out.append(Scenario(f"B {seed}", "short", cfgs, echo(rng, 28, 6), None, 0.0,
                            base.acq_error(rng, 512), None, seed, ("small", "large")[i % 2]))
        ppm = 400.0 if i % 2 == 0 else -400.0
        out.append(Scenario(f"C {seed}", "drift", [config(256, 8, 8, 16, 4)] * 9,
                            echo(rng, 3, 8), None, ppm, base.acq_error(rng, 256), None, seed,
                            ("small", "large")[i % 2]))
        out.append(Scenario(f"D {seed}", "reconfig", case_d(), channel.flat(), None, 0.0,
                            base.acq_error(rng, 256), None, seed, "large"))
    return out


# -----------------------------------------------------------------------------
# Stream
# -----------------------------------------------------------------------------
def stream(scn):
    """Antennas of the build, each with the scenario's path delays and powers
    and a phase of its own on every path."""
    num_ant = ANTENNAS[scn.build]
    samples, symbols = tx.Transmitter(scn.seed).frames(scn.cfgs, start=base.PAD)
    samples = channel.pad(samples, before=base.PAD, after=4096)
    rng = np.random.default_rng([scn.seed, 99])
    links = [scn.path] + [
        channel.Multipath(scn.path.delays,
                          scn.path.taps * np.exp(2j * np.pi * rng.uniform(size=scn.path.taps.size)))
        for _ in range(num_ant - 1)]
    link = channel.Link(links, snr_db=scn.snr, drift=scn.ppm * 1e-6, seed=scn.seed + 7)
    i, q = tx.quantize(link.apply(samples).T)
    refs = {}
    for cfg in scn.cfgs:
        if (cfg.n, cfg.l) not in refs:
            rng = np.random.default_rng([scn.seed, cfg.n])
            snr = 60.0 if scn.snr is None else scn.snr
            refs[(cfg.n, cfg.l)] = stim.preamble_references(rng, scn.path, snr, cfg.n, cfg.l, 1,
                                                            num_ant)[0]
    true = [s.start / (1.0 + scn.ppm * 1e-6) for s in symbols]
    return (i, q, 0), symbols, true, refs


# -----------------------------------------------------------------------------
# Closed loop
# -----------------------------------------------------------------------------
def first_estimate(data, sbc, k, sched, late):
    """Step and stand-in of a first region at symbol k, read late by late."""
    st, symbols, true, refs = data
    cfg = symbols[k].cfg
    sbc.take_reference(refs[(cfg.n, cfg.l)])
    est = sbc.region(st, base.region(cfg, sched, cfg.n // 16, k, first=True), base.T2, AVG,
                     sbc.ant_en, base.MODE)
    sbc.empty()
    used = est.noisi or est.max >= est.end
    end = est.max + cfg.b if used else est.end
    return end - cfg.l + late, used


def track(scn, data, rule):
    """Window start of every symbol from the lock step on. The step is taken
    at the first preamble two or more symbols after its first region."""
    st, symbols, true, refs = data
    sbc = model.Sbc(ANTENNAS[scn.build], base.LOG2_NMAX[scn.build])
    sbc.ant_en = (1 << ANTENNAS[scn.build]) - 1

    first = 1
    sched0 = int(round(true[first])) + scn.acq_err
    step, noisi = first_estimate(data, sbc, first, sched0, scn.forced or 0)
    retried = False
    if rule.bound and abs(step) > step_bound(symbols[first].cfg):
        first = next(j for j in range(first + 2, len(symbols)) if symbols[j].index == 1)
        sched0 = int(round(true[first])) + scn.acq_err
        step, noisi = first_estimate(data, sbc, first, sched0, 0)
        retried = True
    k0 = next(j for j in range(first + 2, len(symbols)) if symbols[j].index == 0)
    s = sched0 + symbols[k0].start - symbols[first].start + step

    mv, state = {}, {}
    rows = []
    epoch, prev = k0, None
    w_acc = d_acc = 0
    held = spread = 0
    decided = w = None
    for k in range(k0, len(symbols)):
        cfg = symbols[k].cfg
        l, b = cfg.l, cfg.b
        shape = (cfg.n, l, b)
        new_epoch = k == k0 or shape != prev
        if new_epoch:
            # the decision made for the next symbol is dropped
            epoch = k
            mv[k] = 0
            state.pop(k + 1, None)
        prev = shape
        if k > k0:
            s += symbols[k].start - symbols[k - 1].start + mv.get(k, 0)
        if k in state:
            noisi, spread, held = state[k]

        # window placement
        if noisi:
            g = l + held - b // 2
            top = l
            target = l + held - min(BACKOFF, b // 2)
        else:
            g = min(spread + b // 2, (spread + l) // 2)
            top = l - (grid(cfg) if rule.grid else 0)
            target = max(l - BACKOFF, g)
        if decided is None or k < decided:
            target = min(target, max(l - b, g))
        target = min(top, max(0, target))
        if w is None or new_epoch:
            w = target
        elif target > w:
            w += 1
        elif target < w and mv.get(k, 0) >= 0:
            w -= 1

        # estimate and decision for k + 2
        sbc.take_reference(refs[(cfg.n, l)])
        est = sbc.region(st, base.region(cfg, s, 0, k), base.T2, AVG, sbc.ant_en, base.MODE)
        if est.noisi:
            e, isi = est.max + b - l, est.max + b // 2
        else:
            e, isi = est.end - l, est.isi
        e_move = e + (grid(cfg) if rule.grid and not est.noisi else 0)
        u = k - epoch
        if u >= AVG - 1:
            if u == AVG - 1:
                w_acc, d_acc = mv.get(epoch, 0), 0
            else:
                w_acc = w_acc + mv.get(k, 0) - mv.get(k - AVG, 0)
                d_acc = d_acc + AVG * mv.get(k + 1, 0) - w_acc
            x = AVG * e_move - d_acc
            move = 0 if est.noisi else 1 if x > AVG * HYST else -1 if x < -AVG * HYST else 0
            nxt = symbols[k + 2].cfg if k + 2 < len(symbols) else cfg
            if (nxt.n, nxt.l, nxt.b) != shape:
                move = 0
            mv[k + 2] = move
            d = spread if est.noisi else min(l, max(0, isi - min(e, 0)))
            state[k + 2] = (est.noisi, d, max(e, held - 1))
            if decided is None:
                decided = k + 2
        rows.append(dict(k=k, frame=symbols[k].frame, index=symbols[k].index, l=l, b=b,
                         start=s + w - true[k], w=w, sched_err=s - true[k], noisi=noisi,
                         retried=retried, step=step))
    return rows


def judge(scn, rows):
    """Windows outside the ISI-free part after the first demodulated frame,
    with the start rounded to a sample."""
    dmax = scn.path.max_delay
    first_frame = rows[0]["frame"]
    counted = [r for r in rows if r["frame"] > first_frame]
    outside = [r for r in counted if not dmax <= round(r["start"]) <= r["l"]]
    return dict(outside=len(outside), counted=len(counted), first=first_frame,
                retried=rows[0]["retried"], step=rows[0]["step"],
                worst=min((r["start"] for r in outside), default=None),
                last=max((r["start"] for r in outside), default=None))


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
def one(scn):
    data = stream(scn)
    return scn, {rule: judge(scn, track(scn, data, rule)) for rule in (FORCE, BUILT)}


def run_all(scns, jobs):
    if jobs > 1:
        with multiprocessing.Pool(jobs) as pool:
            return pool.map(one, scns)
    return [one(s) for s in scns]


def show(r):
    extra = ", set aside once" if r["retried"] else ""
    span = "" if r["worst"] is None else f" ({r['worst']:+.1f} to {r['last']:+.1f})"
    return f"{r['outside']}/{r['counted']} outside{span}, step {r['step']}{extra}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--draws", type=int, default=70)
    parser.add_argument("--target", type=int, default=8)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    began = time.time()

    print("Criteria, fixed in this file before its run:")
    print("  target A and D: no window outside the ISI-free part (max path delay <= start")
    print("    <= L, start rounded to a sample, from the true prefix start) after the first")
    print("    demodulated frame, in every realization; B and C are reported")
    print(f"  draws of the families {', '.join(LEGAL)}: no run that the design in force")
    print("    passes fails with the built rules")
    print(f"M {AVG}, backoff {BACKOFF}, hysteresis {HYST}, T2 {base.T2}, mode {base.MODE}")
    print()

    res = run_all(draws(SEED_DRAWS, args.draws), args.jobs)
    print(f"Draws, seeds {SEED_DRAWS} to {SEED_DRAWS + args.draws - 1}")
    print(f"  {'family':10s} {'runs':>5s} {'failed in force':>16s} {'failed built':>13s} "
          f"{'outside in force':>17s} {'outside built':>14s} {'newly failed':>13s}")
    regressions = []
    for fam in FAMILIES:
        mine = [(s, r) for s, r in res if s.family == fam]
        new = [s.name for s, r in mine if r[FORCE]["outside"] == 0 and r[BUILT]["outside"] > 0]
        if fam in LEGAL:
            regressions += new
        print(f"  {fam:10s} {len(mine):5d} {sum(r[FORCE]['outside'] > 0 for _, r in mine):16d} "
              f"{sum(r[BUILT]['outside'] > 0 for _, r in mine):13d} "
              f"{sum(r[FORCE]['outside'] for _, r in mine):17d} "
              f"{sum(r[BUILT]['outside'] for _, r in mine):14d} {len(new):13d}")
    print(f"  legal runs that pass in force and fail built: {regressions or 'none'}")
    print()

    tg = run_all(targets(args.target), args.jobs)
    print(f"Target cases, seeds {SEED_TARGET} to {SEED_TARGET + args.target - 1}")
    passed = {}
    for scn, res_t in tg:
        print(f"  {scn.name:9s} {scn.build:6s} in force {show(res_t[FORCE]):46s} "
              f"built {show(res_t[BUILT])}")
        case = scn.name.split()[0]
        passed[case] = passed.get(case, 0) + (res_t[BUILT]["outside"] == 0)
    for case in sorted(passed):
        print(f"  case {case}: {passed[case]} of {args.target} realizations without a window "
              "outside")
    ok = (not regressions and passed.get("A") == args.target and passed.get("D") == args.target)
    print(f"\ncriteria {'met' if ok else 'NOT met'}, {time.time() - began:.0f} s")


if __name__ == "__main__":
    main()
