# =============================================================================
# antenna_weight_study.py : antenna measures through the closed loop
# =============================================================================
"""The closed-loop model of the input stage, acquisition, correlator and
window control with the antenna measures of the acquisition (shift vector,
lead antenna, weighted sums) and the correlator's weighted terms, the chain
model behind it with the estimator's weights, against the same streams with
the release sums and with antenna 0 alone. The rules are those of the unit
models (acq_ant_model.py, vzmodel.sbc and vzmodel.chest). Every constant is
a design value, so no draw chooses one; the criteria below were fixed
before any draw was run. Model only, no simulator."""

import argparse
import os
import sys
from multiprocessing import Pool

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "top"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import weight_sets as ws  # noqa: E402  (puts the unit models on the path)
import acq_model as am  # noqa: E402
import acq_ant_model as aam  # noqa: E402
from weight_sets import lm  # noqa: E402
from test_top_tracking import (COMBINING_SEEDS, Config, constellation_snr,  # noqa: E402
                               frame_windows, unit_gains)
from test_top_drift import COMBINING_CFO_SEEDS  # noqa: E402
from vzmodel import channel, rx  # noqa: E402
from vztop import HDL  # noqa: E402

CASE = Config(n=256, l=32, b=8, d=12, bits=6, k=6)
CASE_SNRS = (24.0, 4.0)
HELD_CASE = range(99500, 99540)
HELD_LOOP = range(99000, 99200)
HELD_FADE = range(99400, 99412)
FOUND_EXTRA = 6      # groups that the vector adds to acq_found, about 23 cycles

# -----------------------------------------------------------------------------
# Criteria, fixed before the draws
# -----------------------------------------------------------------------------
# H1  listed case, both builds: combined SNR at least the strong antenna alone
#     in every held-out draw
# E1  equal-class loop draws: zero vector at every found run and check, and
#     SNR equal to the release with its found event at the same latency
# L1  loop draws: lock wherever the release locks; SNR at least
#     max(release, antenna 0 alone) - 0.25 dB in 97 % of the draws where both
#     lock, none below it by more than 1 dB
# F1  fading case (antenna 0 at 30 dB falls silent at symbol 5 of the first
#     demodulated frame, antenna 1 at 15 dB, K 32, 400 ppm): SNR at least the
#     release - 0.25 dB in every draw
# C1  dead, quiet and noisier loop draws with acquisition and the correlator
#     on antenna 0 alone: combined SNR at least antenna 0 alone - 0.1 dB in
#     98 % of the draws, none below - 0.3 dB
SNR_MARGIN = 0.25
SNR_FLOOR = 1.0
L1_SHARE = 0.97
C1_MARGIN, C1_SHARE, C1_FLOOR = 0.1, 0.98, 0.3


# -----------------------------------------------------------------------------
# Loop with the antenna measures
# -----------------------------------------------------------------------------
class AntennaMetric:
    """acq_ant_model.Metric from the loop's per-antenna window sums."""

    def __init__(self, sums, a, thresh, n):
        pr, pi, ec, eh = (s[a] for s in sums[:4])
        r = np.maximum(ec, eh)
        self.above, self.prm, self.pim = am.metric(pr, pi, r, thresh)
        self.above &= r != 0
        self.s = np.maximum(0, am.bitlen(r) - am.NORM_W)
        self.rm = r >> self.s
        self.g = (ec >> self.s) * (eh >> self.s)
        dc = [s[a] for s in sums[4:8]]
        self.dc = am.dc_run_terms(pr, pi, r, dc, np.full(r.size, n))

    capture = aam.Metric.capture
    dc_terms = aam.Metric.dc_terms


class AntennaLoop(lm.Loop):
    """The loop with every search and check decision on the release sums and
    position, coarse CFO, reference and shift vector by the antenna measures."""

    prev = None

    def walk(self, metrics, count, search, checks=(), until=None, takes=None):
        states = [aam.AntState() for _ in range(self.num_ant)]
        valid = np.ones(count, dtype=bool)
        flags = np.full(count, search)
        n_at = np.full(count, self.n)
        snaps = aam.simulate(count, self.num_ant, metrics, valid, np.arange(count), flags,
                             set(), set(), n_at, list(checks), [until], takes or {})
        return snaps.get(until, states)

    def search(self, td_i, td_q):
        start = 2 * self.n + lm.RESTART_AFTER_HOLD + self.n // 2 - 1
        stop = self.groups
        comb, sums, _ = self.weighted_sums(td_i, td_q, start, stop)
        above, prm, pim, rm, dc = self.metric_of(comb, sums)
        count = stop - start
        times = np.arange(start, stop)
        takes = {}
        hits, _ = am.run_logic(times, above, np.ones(count, dtype=bool), prm, pim, rm,
                               self.s.acq_plateau, np.full(count, self.n), self.l,
                               np.ones(count, dtype=bool), [], dc=dc, takes=takes)
        if not hits:
            return None
        f = hits[0]
        k = f["index"]
        found = dict(end=int(times[k]), pre=int(f["pre"]), inc=int(f["inc"]),
                     ref=am.reduced_pair(prm, pim, rm, f["ref_group"]))
        metrics = [AntennaMetric(sums, a, self.s.acq_thresh, self.n)
                   for a in range(self.num_ant)]
        states = self.walk(metrics, count, True, until=k, takes=takes)
        t_e = f["window"][-1]
        present = [st.whas for st in states]
        caps = [st.best if st.whas else None for st in states]
        energy = [st.energy and self.enabled[a] for a, st in enumerate(states)]
        rows = aam.levels(caps, present, energy, [st.dc for st in states],
                          [st.length > 2 * self.n for st in states], self.ncode)
        u, lead, mode = aam.vector(rows, None)
        self.prev = u
        found["shifts"] = u
        found["mode"] = mode
        if mode == "zero":
            found["end"] += FOUND_EXTRA
            return found
        if mode == "lead":
            own = self.lead_run(metrics, states[lead], lead, k, t_e, takes)
            if own is not None:
                mid = int(own.start) + ((int(own.end) - int(own.start)) >> 1)
                found["pre"] = (start + mid - (self.n - 1) - self.l // 2) & lm.MASK32
                best = own.own_best
                found["ref"] = best.pair
                src = (best.re, best.im) if am.level_high(best.pair) else (own.s_re, own.s_im)
                found["inc"] = int(am.coarse_cfo(src[0], src[1], self.n)[1])
                found["ref"] = best.pair
                found["end"] = start + max(int(k), int(own.end) + 1) + FOUND_EXTRA
                found["mode"] = "own"
                return found
        sums_s = [(st.s_re, st.s_im) for st in states]
        pair, x, z = aam.weighted(caps, sums_s, u, energy)
        src = x if am.level_high(pair) else z
        found["inc"] = int(am.coarse_cfo(src[0], src[1], self.n)[1])
        found["ref"] = pair
        found["end"] += FOUND_EXTRA
        found["mode"] = "weighted"
        return found

    def lead_run(self, metrics, state, lead, k, t_e, takes):
        limit = min(self.n // 4, self.n // 2 - 2 * (8 << self.cfg.b_code) - 32)
        st = state.copy()
        g = k
        while st.active:
            g += 1
            if g >= metrics[lead].rm.size or g > t_e + limit:
                return None
            prev = takes.get(g - 1, (False, False))
            aam.update(st, g, metrics[lead], np.ones(g + 1, dtype=bool), g,
                       np.ones(g + 1, dtype=bool), 2 * self.n, prev[0], prev[1])
        hold = max(1, self.s.acq_plateau)
        return st if st.has and hold <= st.length <= 2 * self.n else None

    def check(self, td_i, td_q, sched):
        res = super().check(td_i, td_q, sched)
        if not res or not res["ok"]:
            return res
        lo = sched + self.n - 1 - self.n // 16
        hi = sched + self.n - 1 + self.l + self.n // 16
        start = lo - 2 * self.n
        sums = lm.antenna_sums(td_i, td_q, self.n, start, hi + 2)
        metrics = [AntennaMetric(sums, a, self.s.acq_thresh, self.n)
                   for a in range(self.num_ant)]
        count = hi + 2 - start
        states = self.walk(metrics, count, False, [(0, lo - start, hi - start, count - 1)],
                           count - 1)
        caps = [st.chk for st in states]
        energy = [st.energy and self.enabled[a] for a, st in enumerate(states)]
        rows = aam.levels(caps, [c is not None for c in caps], energy,
                          [st.chk_dc for st in states], [False] * self.num_ant, self.ncode)
        u, lead, mode = aam.vector(rows, self.prev)
        self.prev = u
        res["shifts"] = u
        if mode == "lead":
            res["ref"] = caps[lead].pair
        elif mode == "weighted":
            res["ref"] = aam.weighted(caps, [(0, 0)] * self.num_ant, u, energy)[0]
        return res


class LateLoop(lm.Loop):
    """The release sums with the found event at the latency of the antenna
    measures, to tell arithmetic from timing."""

    def search(self, td_i, td_q):
        found = super().search(td_i, td_q)
        if found is not None:
            found["end"] += FOUND_EXTRA
        return found


def run(stim, cfg, build, ant_en, antenna=False, x=None, late=False):
    """Combined SNR of frames 1 and 2 after lock, with the release sums or
    with the antenna measures, on the stimulus or on the group samples x."""
    num_ant, log2_nmax = ws.BUILDS[build]
    x_i, x_q = x if x is not None else ws.group_samples(stim, num_ant)
    rules = dict(sbc_weights="acq", sbc_round=True) if antenna else {}
    settings = lm.Settings(num_ant=num_ant, log2_nmax=log2_nmax, ant_en=ant_en, **rules)
    loop = (AntennaLoop if antenna else LateLoop if late else lm.Loop)(x_i, x_q, cfg, settings)
    out = loop.run()
    if out is None:
        return dict(snr=None, loop=loop, out=None)
    windows = lm.captured(out["windows"])
    chain = rx.Chain(rx.Settings(num_ant=num_ant, log2_nmax=log2_nmax, ant_en=ant_en,
                                 tf_shift=HDL["RV_CE_TF_SHIFT"],
                                 noise_floor=HDL["RV_CE_NOISE_FLOOR"], llr_scale=255,
                                 symbol_mode=1))
    delivered = [ws.Delivered(sym) for sym in chain.run(windows) if sym.is_data]
    base = out["lock_frame"]
    snr, _, _ = constellation_snr(stim, frame_windows(windows, base, {1, 2}), delivered, base)
    return dict(snr=snr, loop=loop, out=out)


def antenna_run(stim, cfg, build, ant_en, x=None):
    return run(stim, cfg, build, ant_en, antenna=True, x=x)


def vectors(result):
    loop = result["loop"]
    found = result["out"]["found"] if result["out"] else None
    checks = [e.data.get("shifts") for e in loop.events if e.kind == "check" and e.data]
    return ([found["shifts"]] if found else []) + [c for c in checks if c is not None]


# -----------------------------------------------------------------------------
# Draws
# -----------------------------------------------------------------------------
def case_job(args):
    seed, build, cfo = args
    paths = unit_gains(np.random.default_rng(seed), 2)
    num_ant = ws.BUILDS[build][0]
    stim = ws.stimulus(CASE, num_ant, paths, list(CASE_SNRS), seed, cfo)
    alone = antenna_run(stim, CASE, build, 1)
    both = antenna_run(stim, CASE, build, 3)
    release = run(stim, CASE, build, 3)
    return dict(seed=seed, build=build, cfo=cfo, alone=alone["snr"], both=both["snr"],
                release=release["snr"], vectors=vectors(both),
                mode=both["out"]["found"].get("mode") if both["out"] else None)


def loop_job(seed):
    sc = ws.draw_loop(seed)
    cfg, stim = ws.loop_stimulus(sc)
    used = (1 << sc["used"]) - 1
    alone = run(stim, cfg, sc["build"], 1)
    release = run(stim, cfg, sc["build"], used)
    late = run(stim, cfg, sc["build"], used, late=True) if sc["kind"] == "equal" else release
    new = antenna_run(stim, cfg, sc["build"], used)
    off = (0,) + (40,) * (ws.BUILDS[sc["build"]][0] - 1)
    front = ws.run(stim, cfg, sc["build"], used, acq_weights=off, sbc_weights=off)["snr"]
    return dict(seed=seed, build=sc["build"], kind=sc["kind"], best=sc["best"],
                alone=alone["snr"], release=release["snr"], new=new["snr"],
                front=front, vectors=vectors(new) if new["out"] else [],
                same_release=late["snr"] == new["snr"])


def fade_job(args):
    """Antenna 0 at 30 dB falls silent at symbol 5 of the first frame after
    the lock frame, antenna 1 at 15 dB on the same channel power, 400 ppm."""
    seed, build = args
    cfg = Config(n=256, l=32, b=8, d=12, bits=4, k=32)
    num_ant = ws.BUILDS[build][0]
    paths = unit_gains(np.random.default_rng(seed), 2)
    drift = 400e-6 if seed % 2 else -400e-6
    stim = ws.stimulus(cfg, num_ant, paths, [30.0, 15.0], seed, 0.1, drift)
    silent = [channel.Multipath(paths[0].delays, paths[0].taps * 0.0)] + paths[1:]
    dead = ws.stimulus(cfg, num_ant, silent, [30.0, 15.0], seed, 0.1, drift)
    x_i, x_q = ws.group_samples(stim, num_ant)
    y_i, y_q = ws.group_samples(dead, num_ant)
    cut = stim.lead + cfg.frame_len + 5 * (cfg.n + cfg.l)
    x_i[0, cut:], x_q[0, cut:] = y_i[0, cut:], y_q[0, cut:]
    release = run(stim, cfg, build, 3, x=(x_i, x_q))
    new = antenna_run(stim, cfg, build, 3, x=(x_i, x_q))
    return dict(seed=seed, build=build, release=release["snr"], new=new["snr"],
                vectors=vectors(new) if new["out"] else [])


# -----------------------------------------------------------------------------
# Printout
# -----------------------------------------------------------------------------
def fmt(v):
    return "   -  " if v is None else f"{v:6.2f}"


def part_case(pool, seeds, label):
    jobs = [(s, b, 0.0 if s % 2 == 0 else float(np.random.default_rng(s).uniform(-0.9, 0.9)))
            for b in ("small", "large") for s in seeds]
    rows = pool.map(case_job, jobs, chunksize=1)
    print(f"{label}: listed case, 24 dB and 4 dB antennas")
    misses = []
    for r in rows:
        d = None if None in (r["both"], r["alone"]) else r["both"] - r["alone"]
        if d is None or d < 0:
            misses.append(r)
        print(f"  seed {r['seed']} {r['build']:5s} cfo {r['cfo']:+.3f}: alone {fmt(r['alone'])} "
              f"both {fmt(r['both'])} release {fmt(r['release'])} mode {r['mode']} "
              f"vectors {sorted({tuple(v) for v in r['vectors']})}"
              + ("  BELOW" if d is not None and d < 0 else ""))
    print(f"  {len(misses)} of {len(rows)} below the strong antenna alone")
    return misses


def part_loop(pool, seeds):
    rows = pool.map(loop_job, seeds, chunksize=1)
    both_lock = [r for r in rows if r["release"] is not None and r["alone"] is not None]
    lost = [r for r in rows if r["release"] is not None and r["new"] is None]
    below = []
    worst = 0.0
    for r in both_lock:
        if r["new"] is None:
            continue
        d = r["new"] - max(r["release"], r["alone"])
        worst = min(worst, d)
        if d < -SNR_MARGIN:
            below.append(r)
    equal = [r for r in rows if r["kind"] == "equal" and r["new"] is not None]
    eq_bad = [r for r in equal if any(any(v) for v in r["vectors"]) or not r["same_release"]]
    print("L1, E1: loop draws")
    for r in rows:
        print(f"  seed {r['seed']} {r['build']:5s} {r['kind']:7s} best {r['best']:5.1f}: "
              f"alone {fmt(r['alone'])} release {fmt(r['release'])} new {fmt(r['new'])} "
              f"front {fmt(r['front'])} vectors {sorted({tuple(v) for v in r['vectors']})}")
    share = 1 - len(below) / max(1, len(both_lock))
    print(f"  L1: no lock where the release locks in {len(lost)}; {len(below)} of "
          f"{len(both_lock)} more than {SNR_MARGIN} dB below max(release, alone) "
          f"(share met {share:.3f}, criterion {L1_SHARE}); worst {worst:+.2f} dB "
          f"(limit -{SNR_FLOOR})")
    print(f"  E1: {len(eq_bad)} of {len(equal)} equal draws with a nonzero vector or an SNR "
          f"other than the release")
    chest = [r for r in rows if r["kind"] in ("dead", "quiet", "noisier")
             and r["front"] is not None and r["alone"] is not None]
    c_below = [r for r in chest if r["front"] < r["alone"] - C1_MARGIN]
    c_worst = min((r["front"] - r["alone"] for r in chest), default=0.0)
    print(f"  C1: {len(c_below)} of {len(chest)} dead, quiet or noisier draws more than "
          f"{C1_MARGIN} dB below antenna 0 alone with the front end on antenna 0 "
          f"(criterion {C1_SHARE}), worst {c_worst:+.2f} dB (limit -{C1_FLOOR})")


def part_fade(pool, seeds):
    jobs = [(s, b) for b in ("small", "large") for s in seeds]
    rows = pool.map(fade_job, jobs, chunksize=1)
    print("F1: antenna 0 falls silent at symbol 5 of frame 1, K 32, 400 ppm")
    bad = 0
    for r in rows:
        low = None in (r["new"], r["release"]) or r["new"] < r["release"] - SNR_MARGIN
        bad += low
        print(f"  seed {r['seed']} {r['build']:5s}: release {fmt(r['release'])} new "
              f"{fmt(r['new'])} vectors {[tuple(v) for v in r['vectors']]}"
              + ("  BELOW" if low else ""))
    print(f"  {bad} of {len(rows)} more than {SNR_MARGIN} dB below the release")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--part", action="append",
                        choices=("held", "target", "loop", "fade"),
                        help="held: H1 on fresh case draws; target: the seeds of the "
                             "two top-level tests; loop: L1, E1, C1; fade: F1")
    parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args()
    parts = args.part or ["held", "target", "loop", "fade"]
    with Pool(args.jobs) as pool:
        if "held" in parts:
            part_case(pool, HELD_CASE, "H1")
        if "target" in parts:
            jobs = [(s, b, 0.0) for b in ("small", "large") for s in COMBINING_SEEDS]
            jobs += [(s, b, 0.2) for b in ("small", "large") for s in COMBINING_CFO_SEEDS]
            rows = pool.map(case_job, jobs, chunksize=1)
            print("Target: seeds of top/combining_noisy_antenna and "
                  "top/combining_cfo_noisy_antenna")
            for r in rows:
                print(f"  seed {r['seed']} {r['build']:5s} cfo {r['cfo']:+.1f}: alone "
                      f"{fmt(r['alone'])} both {fmt(r['both'])} release {fmt(r['release'])}"
                      + ("  BELOW" if r["both"] is None or r["alone"] is None
                         or r["both"] < r["alone"] else ""))
        if "loop" in parts:
            part_loop(pool, HELD_LOOP)
        if "fade" in parts:
            part_fade(pool, HELD_FADE)


if __name__ == "__main__":
    main()
