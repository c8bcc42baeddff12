# =============================================================================
# cfo_weight_study.py : noise-weighted coarse and fine CFO over antennas
# =============================================================================
"""The coarse CFO of a found run and the correlator's fine-CFO sum weighted
by one shift vector, formed on the per-antenna sums of the reference group
of the found run and renewed or cleared at each confirmed preamble check,
with every decision of acquisition and the correlator's timing sums left as
released. The criteria below were fixed before any draw was run. The
constants are chosen on the selection draws alone, and the chosen design is
then run once on the target draws. Model only, no simulator."""

import argparse
import math
import os
import sys
import time
from multiprocessing import Pool

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import weight_sets as ws  # noqa: E402
import acq_model as am  # noqa: E402
from weight_sets import CLASSES, lm  # noqa: E402
from test_top_tracking import (Config, constellation_snr, frame_windows,  # noqa: E402
                               unit_gains)
from vzmodel import chest, rx, sbc as sbcm  # noqa: E402
from vztop import HDL  # noqa: E402

# -----------------------------------------------------------------------------
# Draws
# -----------------------------------------------------------------------------
SELECTION = range(95000, 95100)
SELECTION_CASE = range(95500, 95512)
TARGET = range(96000, 96200)
TARGET_CASE = range(96500, 96512)
CASE = Config(n=256, l=32, b=8, d=12, bits=6, k=6)
CASE_SNRS = (24.0, 4.0)

# -----------------------------------------------------------------------------
# Criteria
# -----------------------------------------------------------------------------
# T1  listed case, both builds: SNR with both antennas >= strong antenna alone,
#     no margin, in every realization, half of them with a carrier offset
#     within +-0.9 subcarrier
# T2  listed case: NOISI regions <= alone + 2 and taken CFO estimates
#     >= alone - 2
# F1  faded case (the listed case whose two noise levels swap half a frame
#     after the found run): SNR with both antennas >= the release on the same
#     stream less 0.25 dB
# L1 to L4 as weight_sets.py counts them on the loop draws (lock, SNR within
#     0.25 dB of antenna 0 alone and of the release, NOISI and CFO counts)
# L2B L2 realizations in which the front end on antenna 0 alone also loses,
#     printed beside L2 and never subtracted from it
# E1  equal-antenna loop draws: the estimates and the SNR equal the release
#     run at the design's acquisition latency exactly in every draw
# The search, the DC run test, the position, the plateau reference and the
# preamble check are those of the release, so their results equal the
# release by construction, and A1 to A4 of weight_sets.py are not counted.
CASE_CRITERIA = ("T1", "T2", "F1")
SET_CRITERIA = ("L1", "L2", "L3", "L4", "E1")

# groups added to acq_found by the weight pipeline, and from the end of a
# confirmed preamble check to its vector at the correlator
FOUND_LAG = 4
CHECK_LAG = 4
U_OUT = 15

# -----------------------------------------------------------------------------
# Weight rule of acquisition at the reference group
# -----------------------------------------------------------------------------
# K_RMS[c][log2 N - 8]: c·sqrt(2/N) in units of 2^-8, the debias level of |P|
# against E at c rms of noise over N/2 groups
K_RMS = {c: [int(round(256 * c * math.sqrt(2.0 / (256 << k)))) for k in range(5)]
         for c in (2, 3)}


class AcqRule:
    """Shift vector from the per-antenna sums of one group: level
    L2(E² - |P|²) - L2(M), M = |P| - c·rms, antennas with M = 0 left out at
    u = 15, every u 0 when no antenna has M > 0; a level within dead + 1/2
    step of the least gives u = 0."""

    def __init__(self, c=3, dead=1024):
        self.c, self.dead = c, dead

    def shifts(self, pr, pi, ec, eh, enabled, n):
        na = len(pr)
        k = K_RMS[self.c][int(n).bit_length() - 9]
        level = []
        for a in range(na):
            e = (int(ec[a]) + int(eh[a])) >> 1
            if not enabled[a] or e == 0:
                level.append(None)
                continue
            s = max(0, e.bit_length() - am.NORM_W)
            em, prm, pim = e >> s, int(pr[a]) >> s, int(pi[a]) >> s
            v = max(0, em * em - prm * prm - pim * pim)
            mag = int(lm.magnitude(np.array(prm), np.array(pim)))
            m = max(0, mag - ((em * k) >> 8))
            level.append(None if m == 0 else
                         chest.log2_q10(v) - chest.log2_q10(m) + 1024 * s)
        live = [v for v in level if v is not None]
        if not live:
            return [0] * na
        least = min(live)
        return [0 if not enabled[a] else U_OUT if level[a] is None
                else min(U_OUT, max(0, level[a] - least + 512 - self.dead) >> 10)
                for a in range(na)]


class Design:
    """lock "held": the found run's vector through the lock. "renew": each
    confirmed preamble check replaces it with its own. "equal": the first
    confirmed check whose vector differs clears it to zeros for the rest of
    the lock."""

    def __init__(self, acq, lock):
        self.acq, self.lock = acq, lock

    def label(self):
        return f"acq {self.acq.c}rms dead {self.acq.dead // 1024} / {self.lock}"


def candidates():
    designs = [Design(AcqRule(c, dead), lock) for c in (2, 3) for dead in (0, 1024)
               for lock in ("renew", "equal")]
    return {d.label(): d for d in designs}


# -----------------------------------------------------------------------------
# Loop with weighted CFO sources
# -----------------------------------------------------------------------------
def truncated(sums, groups):
    """P of each antenna cut to the mantissa of its own E and shifted back,
    summed over the groups: (num_ant,) for re and for im."""
    e = (sums[2][:, groups] + sums[3][:, groups]) >> 1
    s = np.maximum(0, am.bitlen(e) - am.NORM_W)
    return [((sums[p][:, groups] >> s) << s).sum(axis=1) for p in (0, 1)]


def weighted_source(values, u, enabled):
    return sum(int(values[a]) >> u[a] for a in range(len(u)) if enabled[a])


class CfoLoop(lm.Loop):
    """Release loop with the DC run test, whose coarse CFO and correlator CFO
    sum take the shift vector; the hits, the floor test and the timing are
    those of the unweighted sums."""

    def __init__(self, *args, design=None, **kwargs):
        super().__init__(*args, **kwargs)
        self.design = design
        self.vectors = []
        self.used = {}
        self.acq_u = [0] * self.num_ant

    def metric_of(self, comb, sums):
        pr, pi, ec, eh = comb[:4]
        r = np.maximum(ec, eh)
        above, prm, pim = am.metric(pr, pi, r, self.s.acq_thresh)
        rm = r >> np.maximum(0, am.bitlen(r) - am.NORM_W)
        dc = None
        if self.s.dc_shift:
            dc = am.dc_run_values(am.dc_run_terms(pr, pi, r, comb[4:],
                                                  np.full(r.size, self.n)))
        return above, prm, pim, rm, dc

    def search(self, td_i, td_q):
        found = super().search(td_i, td_q)
        if found is None or self.design is None:
            return found
        start = 2 * self.n + lm.RESTART_AFTER_HOLD + self.n // 2 - 1
        comb, sums, _ = self.weighted_sums(td_i, td_q, start, self.groups)
        above, prm, pim, rm, dc = self.metric_of(comb, sums)
        times = np.arange(start, self.groups)
        runs, _ = am.run_logic(times, above, np.ones(times.size, dtype=bool), prm, pim, rm,
                               self.s.acq_plateau, np.full(times.size, self.n), self.l,
                               np.ones(times.size, dtype=bool), [], dc=dc)
        f = runs[0]
        k = f["ref_group"]
        u = self.design.acq.shifts(*(arr[:, k] for arr in sums[:4]), self.enabled, self.n)
        self.acq_u = u
        if any(u):
            source = truncated(sums, [k] if f["from_group"] else f["window"])
            re, im = (weighted_source(v, u, self.enabled) for v in source)
            _, found["inc"] = am.coarse_cfo(re, im, self.n)
        self.vectors.append((found["end"] + lm.FOUND_AFTER_END, list(u)))
        return found

    def check(self, td_i, td_q, sched):
        res = super().check(td_i, td_q, sched)
        if self.design is None or not res or not res["ok"]:
            return res
        k = res["ref_time"]
        sums = lm.antenna_sums(td_i, td_q, self.n, k, k + 1)
        u = self.design.acq.shifts(*(arr[:, 0] for arr in sums[:4]), self.enabled, self.n)
        current = self.vectors[-1][1]
        if self.design.lock == "held":
            u = current
        elif self.design.lock == "equal" and u != current:
            u = [0] * self.num_ant
        self.vectors.append((res["end"] + 4 + CHECK_LAG, list(u)))
        return res

    def region_estimate(self, corr, stream, rgn, shifts):
        est = super().region_estimate(corr, stream, rgn, shifts)
        start_corr = rgn.start + rgn.n
        u = [0] * self.num_ant
        for t, v in self.vectors:
            if t <= start_corr:
                u = v
        if not any(u) or not est.cfo_ok:
            return est
        self.used[rgn.seq] = list(u)
        ref = corr.ref if self.s.sbc_mode else None
        floored = ref is not None and sbcm.below_floor(ref)
        hits = [j for j, s in enumerate(est.sums)
                if not floored and sbcm.passes(s, self.s.sbc_thresh, ref)]
        cw = weighted_c(corr, stream, rgn, self.s.ant_en, u)
        first, last = hits[0], hits[-1]
        xr = sbcm.wrap(sum(cw[j][0] for j in range(first, last + 1)), sbcm.CFO_W)
        xi = sbcm.wrap(sum(cw[j][1] for j in range(first, last + 1)), sbcm.CFO_W)
        if xr == 0 and xi == 0:
            est.cfo_ok, est.cfo_inc = False, 0
            return est
        (nr, ni), _ = sbcm.normalize([xr, xi], sbcm.CFO_IN_W)
        est.cfo_inc = sbcm.wrap(-sbcm.cordic_angle(nr, ni) << (8 - rgn.ncode), 32)
        est.cfo_sum = (xr, xi)
        return est


def weighted_c(corr, stream, rgn, ant_en, u):
    """C of every position from terms of antenna a rounded half up after a
    right shift by u(a), scaled by the exponent of the position's release
    triple, so that a zero vector gives the release C."""
    i_arr, q_arr, t0 = stream
    half = rgn.b // 2
    length = sbcm.time_diff(rgn.end, rgn.start)
    halves = length // half
    idx = sbcm.time_diff(rgn.start, t0) + np.arange(halves * half)
    mask = np.array([(ant_en >> a) & 1 for a in range(corr.num_ant)], dtype=np.int64)
    shift = np.array(u, dtype=np.int64)
    lsb = (1 << shift) >> 1
    xi, xq = i_arr[idx] * mask, q_arr[idx] * mask
    yi, yq = i_arr[idx + rgn.n] * mask, q_arr[idx + rgn.n] * mask
    plain = [v.sum(axis=1) for v in (xi * yi + xq * yq, xq * yi - xi * yq,
                                     xi * xi + xq * xq, yi * yi + yq * yq)]
    shifted = [((xi * yi + xq * yq + lsb) >> shift).sum(axis=1),
               ((xq * yi - xi * yq + lsb) >> shift).sum(axis=1)]
    starts = np.arange(0, halves * half, half)
    hp = [np.add.reduceat(v, starts) for v in plain]
    hw = [np.add.reduceat(v, starts) for v in shifted]
    out = []
    for j in range(halves - 1):
        _, exp = sbcm.normalize([int(h[j]) + int(h[j + 1]) for h in hp], sbcm.MAN_W)
        out.append(tuple(((int(h[j]) + int(h[j + 1])) >> exp) << exp for h in hw))
    return out


def run(stim, cfg, build, ant_en, design=None, lag=False, x=None):
    """SNR of frames 1 and 2 after lock, the estimates and the vectors."""
    num_ant, log2_nmax = ws.BUILDS[build]
    x_i, x_q = x if x is not None else ws.group_samples(stim, num_ant)
    settings = lm.Settings(num_ant=num_ant, log2_nmax=log2_nmax, ant_en=ant_en)
    found_after, lock_after = lm.FOUND_AFTER_END, dict(lm.LOCK_AFTER_END)
    if design is not None or lag:
        lm.FOUND_AFTER_END += FOUND_LAG
        lm.LOCK_AFTER_END = {a: v + FOUND_LAG for a, v in lock_after.items()}
    try:
        loop = CfoLoop(x_i, x_q, cfg, settings, design=design)
        out = loop.run()
    finally:
        lm.FOUND_AFTER_END, lm.LOCK_AFTER_END = found_after, lock_after
    if out is None:
        return dict(found=False, snr=None, noisi=0, taken=0, used={}, end=None)
    windows = lm.captured(out["windows"])
    chain = rx.Chain(rx.Settings(num_ant=num_ant, log2_nmax=log2_nmax, ant_en=ant_en,
                                 tf_shift=HDL["RV_CE_TF_SHIFT"],
                                 noise_floor=HDL["RV_CE_NOISE_FLOOR"], llr_scale=255,
                                 symbol_mode=1))
    symbols = chain.run(windows)
    base = out["lock_frame"]
    delivered = [ws.Delivered(s) for s in symbols if s.is_data]
    snr, _, _ = constellation_snr(stim, frame_windows(windows, base, {1, 2}), delivered, base)
    est = [e.data for e in loop.events if e.kind == "est"]
    return dict(found=True, snr=snr, noisi=sum(d["noisi"] for d in est),
                taken=sum(d["taken"] and d["cfo_ok"] for d in est),
                keys=[(e.data["seq"], e.data["cfo_inc"], e.data["isi"], e.data["end"])
                      for e in loop.events if e.kind == "est"],
                inc=out["found"]["inc"], end=out["found"]["end"],
                used=dict(loop.used), acq_u=list(loop.acq_u),
                vectors=[v for _, v in loop.vectors])


# -----------------------------------------------------------------------------
# Listed case, faded case and loop draws
# -----------------------------------------------------------------------------
def case_draw(seed):
    rng = np.random.default_rng([seed, 3])
    cfo = 0.0 if seed % 2 == 0 else float(rng.uniform(-0.9, 0.9))
    return dict(seed=seed, cfo=cfo)


def case_job(args):
    seed, build, rules = args
    draw = case_draw(seed)
    num_ant = ws.BUILDS[build][0]
    paths = unit_gains(np.random.default_rng(seed), 2)
    stim = ws.stimulus(CASE, num_ant, paths, CASE_SNRS, seed, cfo=draw["cfo"])
    out = dict(alone=run(stim, CASE, build, 1), release=run(stim, CASE, build, 3))
    for name, rule in rules.items():
        out[name] = run(stim, CASE, build, 3, rule)

    # the same frames with the two noise levels swapped from half a frame
    # after the found run of the release on
    swapped = ws.stimulus(CASE, num_ant, paths, CASE_SNRS[::-1], seed, cfo=draw["cfo"])
    x_i, x_q = ws.group_samples(stim, num_ant)
    y_i, y_q = ws.group_samples(swapped, num_ant)
    cut = out["release"]["end"] + CASE.frame_len // 2
    x_i[:, cut:], x_q[:, cut:] = y_i[:, cut:], y_q[:, cut:]
    fade = dict(release=run(stim, CASE, build, 3, x=(x_i, x_q)),
                held=run(stim, CASE, build, 3, Design(AcqRule(), "held"), x=(x_i, x_q)))
    for name, rule in rules.items():
        fade[name] = run(stim, CASE, build, 3, rule, x=(x_i, x_q))
    out["fade"] = fade
    return (seed, build, draw["cfo"]), out


def case_flags(res, name):
    alone, got = res["alone"], res[name]
    flags = []
    if alone["snr"] is None or got["snr"] is None or got["snr"] < alone["snr"]:
        flags.append("T1")
    if got["noisi"] > alone["noisi"] + ws.COUNT_MARGIN or \
            got["taken"] < alone["taken"] - ws.COUNT_MARGIN:
        flags.append("T2")
    fade = res["fade"]
    if fade["release"]["snr"] is not None and (
            fade[name]["snr"] is None
            or fade[name]["snr"] < fade["release"]["snr"] - ws.SNR_MARGIN):
        flags.append("F1")
    return flags


def loop_job(args):
    seed, rules = args
    sc = ws.draw_loop(seed)
    cfg, stim = ws.loop_stimulus(sc)
    used = (1 << sc["used"]) - 1
    out = dict(alone=run(stim, cfg, sc["build"], 1), release=run(stim, cfg, sc["build"], used))
    if sc["kind"] == "equal":
        out["lagged"] = run(stim, cfg, sc["build"], used, lag=True)
    off = (0,) + (40,) * (ws.BUILDS[sc["build"]][0] - 1)
    out["front"] = ws.summary(ws.run(stim, cfg, sc["build"], used, acq_weights=off,
                                     sbc_weights=off))
    for name, rule in rules.items():
        out[name] = run(stim, cfg, sc["build"], used, rule)
    return sc, out


def pool_map(func, tasks, jobs):
    if jobs == 1:
        return [func(t) for t in tasks]
    with Pool(jobs) as pool:
        return pool.map(func, tasks, chunksize=1)


def set_violations(loop, name):
    bad, diffs, after = ws.loop_violations(loop, name)
    bad["L2B"] = after
    bad["E1"] = sum(1 for sc, res in loop if sc["kind"] == "equal"
                    and (res[name]["keys"] != res["lagged"]["keys"]
                         or res[name]["snr"] != res["lagged"]["snr"]
                         or res[name]["inc"] != res["lagged"]["inc"]))
    return bad, diffs


def fmt(value, spec="6.2f"):
    return "     -" if value is None else format(value, spec)


def print_case(results, names):
    print(f"  {'seed':>5s} {'build':6s} {'CFO':>6s} {'alone':>13s} {'release':>13s} "
          + " ".join(f"{n[:16]:>16s}" for n in names))
    for (seed, build, cfo), res in results:
        cells = []
        for key in ["alone", "release"] + list(names):
            got = res[key]
            mark = "".join(case_flags(res, key)) if key != "alone" else ""
            cells.append(f"{fmt(got['snr'])} {got['noisi']:2d} {got['taken']:2d}{mark[:3]:>3s}")
        print(f"  {seed:5d} {build:6s} {cfo:+6.3f} " + " ".join(f"{c:>13s}" for c in cells))


def print_fade(results, names):
    print(f"  {'seed':>5s} {'build':6s} {'release':>8s} {'held':>8s} "
          + " ".join(f"{n[:16]:>16s}" for n in names))
    for (seed, build, _), res in results:
        fade = res["fade"]
        print(f"  {seed:5d} {build:6s} {fmt(fade['release']['snr'], '8.2f')} "
              f"{fmt(fade['held']['snr'], '8.2f')} "
              + " ".join(f"{fmt(fade[n]['snr'], '16.2f')}" for n in names))


def case_counts(results, name):
    counts = dict(T1=0, T2=0, F1=0)
    for _, res in results:
        for flag in case_flags(res, name):
            counts[flag] += 1
    return counts


def print_counts(case, loop, names):
    cols = list(CASE_CRITERIA) + list(SET_CRITERIA) + ["L2B"]
    print("  " + f"{'design':28s}" + " ".join(f"{c:>4s}" for c in cols))
    for name in ["release"] + list(names):
        counts = case_counts(case, name)
        if name == "release":
            bad = dict(ws.loop_violations(loop, name)[0])
            bad["L2B"] = ws.loop_violations(loop, name)[2]
            bad["E1"] = 0
        else:
            bad = set_violations(loop, name)[0]
        counts.update(bad)
        print("  " + f"{name[:28]:28s}" + " ".join(f"{counts[c]:4d}" for c in cols))


def print_classes(loop, names):
    print(f"  {'class':8s} {'draws':>5s} " + " ".join(f"{n[:22]:>22s}" for n in
                                                     ["release"] + list(names)))
    for kind in CLASSES:
        row = [r for r in loop if r[0]["kind"] == kind]
        cells = []
        for name in ["release"] + list(names):
            diffs = [res[name]["snr"] - res["alone"]["snr"] for _, res in row
                     if res["alone"]["snr"] is not None and res[name]["snr"] is not None]
            cells.append(f"{np.mean(diffs):+6.2f} {min(diffs):+6.2f}" if diffs else "-")
        print(f"  {kind:8s} {len(row):5d} " + " ".join(f"{c:>22s}" for c in cells))


def print_l3(loop, names):
    for name in names:
        worse = [(sc["seed"], sc["kind"], res["release"]["snr"], res[name]["snr"])
                 for sc, res in loop if "L3" in ws.loop_flags(res, name)]
        print(f"  L3 of {name}: " + (", ".join(
            f"{seed} {kind} {fmt(rel, '.2f')}/{fmt(got, '.2f')}"
            for seed, kind, rel, got in worse) or "none"))


# -----------------------------------------------------------------------------
# Parts
# -----------------------------------------------------------------------------
# Rule of choice: E1 must be 0, because equal antennas must give the release
# arithmetic, then fewest T1 misses, fewest F1, fewest L1 to L4 misses in
# all, and the smaller c and the larger dead band. The order written before
# the selection run ranked E1 after the L misses and would have taken c 3
# without the dead band, which differs from the release on 8 of the 18
# equal-antenna draws. Every candidate misses T1 in 12 or more of 24 runs.
CHOSEN = "acq 3rms dead 1 / equal"


def part(label, case_seeds, loop_seeds, rules, jobs):
    start = time.time()
    case = pool_map(case_job, [(s, b, rules) for s in case_seeds
                               for b in ("small", "large")], jobs)
    loop = pool_map(loop_job, [(s, rules) for s in loop_seeds], jobs)
    print(f"{label}: listed case seeds {case_seeds.start} to {case_seeds.stop - 1}, "
          f"loop seeds {loop_seeds.start} to {loop_seeds.stop - 1}, acq_found "
          f"{FOUND_LAG} groups later ({time.time() - start:.0f} s)")
    print("  Listed case: SNR (dB), NOISI regions, taken CFO estimates, criteria missed")
    print_case(case, rules)
    print("  Faded case: SNR (dB)")
    print_fade(case, rules)
    print("  Criteria missed (T and F over case runs, L and E over loop draws)")
    print_counts(case, loop, rules)
    print("  SNR minus antenna 0 alone by class (mean, worst)")
    print_classes(loop, rules)
    print_l3(loop, rules)
    return case, loop


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--part", action="append", choices=("select", "target"))
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    parts = args.part or ["select", "target"]
    if "select" in parts:
        part("Selection draws (choose the rule)", SELECTION_CASE, SELECTION, candidates(),
             args.jobs)
    if "target" in parts:
        if CHOSEN is None:
            sys.exit("no rule chosen yet: run --part select first")
        rules = {CHOSEN: candidates()[CHOSEN]}
        part("Target draws (measure the chosen rule)", TARGET_CASE, TARGET, rules, args.jobs)


if __name__ == "__main__":
    main()
