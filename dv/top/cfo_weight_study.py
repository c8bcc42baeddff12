# =============================================================================
# cfo_weight_study.py : noise-weighted coarse and fine CFO over antennas
# =============================================================================
"""The coarse CFO of a found run and the correlator's fine-CFO sum weighted
by one shift vector per run, formed on the per-antenna sums of the run's
reference group, with every decision of acquisition and the correlator's
timing sums left as released. In lock the vector is held, or replaced by one
that the channel estimator forms from each antenna's noise and pilot power.
Criteria are fixed below before any draw is run. The constants are chosen on
the selection draws alone, and the chosen design is then run once on the
target draws. Model only, no simulator."""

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
# L1 to L4 as weight_sets.py counts them on the loop draws (lock, SNR within
#     0.25 dB of antenna 0 alone and of the release, NOISI and CFO counts)
# L2B L2 realizations in which the front end on antenna 0 alone also loses,
#     printed beside L2 and never subtracted from it
# E1  equal-antenna loop draws: the estimates and the SNR equal the release
#     exactly in every draw (no shift other than 0 reaches the correlator)
# Acquisition (A1 to A4 of weight_sets.py) is not counted: the search, the
# DC share, the coarse CFO, the plateau reference and the preamble check are
# those of the release, so their results equal the release by construction.
CASE_CRITERIA = ("T1", "T2")
SET_CRITERIA = ("L1", "L2", "L3", "L4", "E1")

# symbols from a finished estimator symbol to the first correlator region
# that uses its shifts
DELAY = 3
PASSES = 2
# groups from a new best of the release pair to its shift vector in force
U_LAG = 3

# -----------------------------------------------------------------------------
# Weight rule of the estimator
# -----------------------------------------------------------------------------
T_STEP = 7              # table index t >> 7, 1/8 octave per entry
T_ENTRIES = 128
U_OUT = 15


def inverse_table():
    """C(i) = 1024·log2((1 + 2ρ)/ρ) at the middle of entry i, ρ = 2^t - 1:
    the inverse of the variance-minimizing weight ρ/(σ²(1 + 2ρ)) of a prefix
    correlation, less 1/σ²."""
    out = []
    for i in range(T_ENTRIES):
        rho = 2.0 ** ((i + 0.5) * (1 << T_STEP) / 1024.0) - 1.0
        out.append(int(round(1024 * math.log2((1 + 2 * rho) / rho))))
    return out


C_TABLE = inverse_table()


class CfoRule:
    """form "none": the shifts of the found run held through lock. form
    "snr": level
    λ' + C(t), antennas with t below t_min (Q.10 octaves) left out at
    u = 15, every u 0 when no enabled antenna is above t_min."""

    def __init__(self, form="snr", t_min=1024, nearest=False):
        self.form, self.t_min, self.nearest = form, t_min, nearest

    def label(self):
        if self.form == "none":
            return "held"
        return f"snr t>={self.t_min / 1024:.2f} {'near' if self.nearest else 'down'}"

    def shifts(self, lam, t, lam_floor, enabled, weigh):
        na = len(lam)
        if not weigh or self.form == "none":
            return None
        if not any(enabled):
            return [0] * na
        lev = [max(v, lam_floor) for v in lam]
        seen = [enabled[a] and t[a] >= self.t_min for a in range(na)]
        if not any(seen):
            return [0] * na
        level = [lev[a] + C_TABLE[min(T_ENTRIES - 1, t[a] >> T_STEP)] if seen[a] else None
                 for a in range(na)]
        least = min(v for v in level if v is not None)
        add = 512 if self.nearest else 0
        return [0 if not enabled[a] else U_OUT if level[a] is None
                else min(U_OUT, (level[a] - least + add) >> 10) for a in range(na)]


def candidates():
    designs = []
    for c in (2, 3):
        for dead in (0, 1024):
            for cfo in (CfoRule("none"), CfoRule("snr", 1024), CfoRule("snr", 2048)):
                designs.append(Design(AcqRule(c, dead), cfo))
    return {d.label(): d for d in designs}


# -----------------------------------------------------------------------------
# Weight rule of acquisition at the reference group
# -----------------------------------------------------------------------------
# K_RMS[c][log2 N - 8]: c·sqrt(2/N) in units of 2^-8, the debias level of |P|
# against E at c rms of noise over N/2 groups
K_RMS = {c: [int(round(256 * c * math.sqrt(2.0 / (256 << k)))) for k in range(5)]
         for c in (2, 3)}


class AcqRule:
    """One shift vector per found run from the per-antenna sums of its
    reference group: level L2(E² - |P|²) - L2(M), M = |P| - c·rms, antennas
    with M = 0 left out at u = 15, every u 0 when no antenna has M > 0; a
    level within dead + 1/2 step of the least gives u = 0."""

    def __init__(self, c=3, dead=1024):
        self.c, self.dead = c, dead

    def label(self):
        return f"acq {self.c}rms dead {self.dead / 1024:.0f}"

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
    def __init__(self, acq, cfo):
        self.acq, self.cfo = acq, cfo

    def label(self):
        return f"{self.acq.label()} / {self.cfo.label()}"


# -----------------------------------------------------------------------------
# Loop with a weighted CFO sum
# -----------------------------------------------------------------------------
class CfoLoop(lm.Loop):
    """Release loop whose correlator CFO sum takes per-symbol shifts; the
    hits, the floor test and the timing are those of the unweighted sums."""

    def __init__(self, *args, acq_rule=None, cfo_shifts=None, **kwargs):
        super().__init__(*args, **kwargs)
        self.acq_rule = acq_rule
        self.acq_u = [0] * self.num_ant
        self.cfo_shifts = cfo_shifts or {}
        self.used = {}

    def search(self, td_i, td_q):
        found = super().search(td_i, td_q)
        if found is None or self.acq_rule is None:
            return found
        # the release search again, for its per-antenna sums and run
        start = 2 * self.n + lm.RESTART_AFTER_HOLD + self.n // 2 - 1
        comb, sums, _ = self.weighted_sums(td_i, td_q, start, self.groups)
        above, prm, pim, rm, dc = self.metric_of(comb, sums)
        times = np.arange(start, self.groups)
        runs, _ = am.run_logic(times, above, np.ones(times.size, dtype=bool), prm, pim, rm,
                               self.s.acq_plateau, np.full(times.size, self.n), self.l,
                               np.ones(times.size, dtype=bool), [], dc=dc)
        f = runs[0]
        inc, u, kw = self.weighted_reference(sums, prm, pim, rm, f["window"])
        self.acq_u = u
        found["acq_u"] = u
        if kw is not None:
            found["inc"] = inc
            found["acq_ref_w"] = int(times[kw])
        return found

    def weighted_reference(self, sums, prm, pim, rm, window):
        """Walk the run group by group. Each new best of the release pair
        captures that group's per-antenna sums, and its shift vector applies
        from U_LAG groups later. The weighted pair of a group is formed with
        the vector in force, and a vector change restarts the weighted best
        and the weighted run sum, so that only pairs of one vector are
        compared. The coarse CFO is the weighted best's P at a coefficient
        of 3/4 or more, else the weighted run sum since the last change. A
        vector of zeros at the run end leaves the release coarse CFO."""
        cache = {}

        def weighted(u):
            key = tuple(u)
            if key not in cache:
                comb = lm.combine(sums, list(u), self.enabled)
                r = np.maximum(comb[2], comb[3])
                _, pr_w, pi_w = am.metric(comb[0], comb[1], r, self.s.acq_thresh)
                cache[key] = (pr_w, pi_w, r >> np.maximum(0, am.bitlen(r) - am.NORM_W))
            return cache[key]

        best = best_pair = None
        pending = []
        u_cur = None
        w_best = w_pair = None
        w_re = w_im = 0
        for pos, j in enumerate(window):
            while pending and pending[0][0] <= pos:
                _, u_new = pending.pop(0)
                if u_new != u_cur:
                    u_cur = u_new
                    w_best = w_pair = None
                    w_re = w_im = 0
            if u_cur is not None:
                pr_w, pi_w, rm_w = weighted(u_cur)
                pair = am.reduced_pair(pr_w, pi_w, rm_w, j)
                if rm_w[j] != 0 and (w_best is None or am.ratio_greater(pair, w_pair)):
                    w_best, w_pair = j, pair
                w_re += int(pr_w[j])
                w_im += int(pi_w[j])
            pair = am.reduced_pair(prm, pim, rm, j)
            if rm[j] != 0 and (best is None or am.ratio_greater(pair, best_pair)):
                best, best_pair = j, pair
                u = self.acq_rule.shifts(*(arr[:, j] for arr in sums[:4]), self.enabled,
                                         self.n)
                pending.append((pos + U_LAG, u))
        if u_cur is None or w_best is None or not any(u_cur):
            return None, [0] * self.num_ant, None
        pr_w, pi_w, _ = weighted(u_cur)
        if am.level_high(w_pair):
            _, inc = am.coarse_cfo(pr_w[w_best], pi_w[w_best], self.n)
        else:
            _, inc = am.coarse_cfo(w_re, w_im, self.n)
        return inc, list(u_cur), w_best

    def region_estimate(self, corr, stream, rgn, shifts):
        est = super().region_estimate(corr, stream, rgn, shifts)
        u = self.cfo_shifts.get(rgn.seq)
        if u is None:
            u = self.acq_u
        if u is None or not any(u) or not est.cfo_ok:
            return est
        self.used[rgn.seq] = list(u)
        ref = corr.ref if self.s.sbc_mode else None
        floored = ref is not None and sbcm.below_floor(ref)
        hits = [j for j, s in enumerate(est.sums)
                if not floored and sbcm.passes(s, self.s.sbc_thresh, ref)]
        new = lm.weighted_triples(corr, stream, rgn, self.s.ant_en, u, rounded=True)
        first, last = hits[0], hits[-1]
        xr = sbcm.wrap(sum(new[j][0] for j in range(first, last + 1)), sbcm.CFO_W)
        xi = sbcm.wrap(sum(new[j][1] for j in range(first, last + 1)), sbcm.CFO_W)
        if xr == 0 and xi == 0:
            est.cfo_ok, est.cfo_inc = False, 0
            return est
        (nr, ni), _ = sbcm.normalize([xr, xi], sbcm.CFO_IN_W)
        est.cfo_inc = sbcm.wrap(-sbcm.cordic_angle(nr, ni) << (8 - rgn.ncode), 32)
        est.cfo_sum = (xr, xi)
        return est


def chain_states(chain, windows):
    """Run the chain over the windows and keep, per sequence number, the
    estimator's λ, t and weight state after that symbol."""
    est = chain.estimator
    states = {}
    lam_floor = chest.log2_q10(HDL["RV_CE_NOISE_FLOOR"])
    inner = est.symbol

    def symbol(desc, received, ant_en, tf_shift, noise_floor):
        out = inner(desc, received, ant_en, tf_shift, noise_floor)
        if "a_sum" in out:
            ln = chest.log2_q10(out["n_stat"])
            t = [chest.log2_q10(out["a_sum"][a]) - ln - max(est.lam[a], lam_floor)
                 for a in range(len(est.lam))]
            enabled = [bool((ant_en >> a) & 1) for a in range(len(est.lam))]
            states[desc["seq"]] = (list(est.lam), t, enabled, bool(est.weigh))
        return out

    est.symbol = symbol
    symbols = chain.run(windows)
    est.symbol = inner
    return symbols, states, lam_floor


def shift_map(states, lam_floor, rule):
    """Correlator shifts by sequence number: those of the last estimator
    symbol at least DELAY before it; none before the first."""
    if rule is None or not states:
        return {}
    seqs = sorted(states)
    per = {s: rule.shifts(lam, t, lam_floor, en, weigh)
           for s, (lam, t, en, weigh) in states.items()}
    out = {}
    for seq in range(seqs[0] + DELAY, seqs[-1] + DELAY + 40):
        older = [s for s in seqs if s <= seq - DELAY]
        if per[older[-1]] is not None:
            out[seq] = per[older[-1]]
    return out


def run(stim, cfg, build, ant_en, design=None, passes=PASSES, trace=False):
    """SNR of frames 1 and 2 after lock; the CFO shifts of pass k come from
    the estimator states of pass k - 1, pass 1 being the release."""
    num_ant, log2_nmax = ws.BUILDS[build]
    x_i, x_q = ws.group_samples(stim, num_ant)
    settings = lm.Settings(num_ant=num_ant, log2_nmax=log2_nmax, ant_en=ant_en)
    cfo_shifts = {}
    history = []
    for _ in range(passes if design is not None else 1):
        loop = CfoLoop(x_i, x_q, cfg, settings, cfo_shifts=cfo_shifts,
                       acq_rule=design.acq if design else None)
        out = loop.run()
        if out is None:
            return dict(found=False, snr=None, noisi=0, taken=0, used={}, history=history)
        windows = lm.captured(out["windows"])
        chain = rx.Chain(rx.Settings(num_ant=num_ant, log2_nmax=log2_nmax, ant_en=ant_en,
                                     tf_shift=HDL["RV_CE_TF_SHIFT"],
                                     noise_floor=HDL["RV_CE_NOISE_FLOOR"], llr_scale=255,
                                     symbol_mode=1))
        symbols, states, lam_floor = chain_states(chain, windows)
        base = out["lock_frame"]
        delivered = [ws.Delivered(s) for s in symbols if s.is_data]
        snr, wrong, _ = constellation_snr(stim, frame_windows(windows, base, {1, 2}),
                                          delivered, base)
        est = [e.data for e in loop.events if e.kind == "est"]
        result = dict(found=True, snr=snr, noisi=sum(d["noisi"] for d in est),
                      taken=sum(d["taken"] and d["cfo_ok"] for d in est),
                      keys=[(e.data["seq"], e.data["cfo_inc"], e.data["isi"], e.data["end"])
                            for e in loop.events if e.kind == "est"],
                      used=dict(loop.used), acq_u=list(loop.acq_u))
        history.append(snr)
        if design is not None:
            cfo_shifts = shift_map(states, lam_floor, design.cfo)
    result["history"] = history
    if trace:
        result["states"] = states
    return result


# -----------------------------------------------------------------------------
# Listed case and loop draws
# -----------------------------------------------------------------------------
def case_draw(seed):
    rng = np.random.default_rng([seed, 3])
    cfo = 0.0 if seed % 2 == 0 else float(rng.uniform(-0.9, 0.9))
    return dict(seed=seed, cfo=cfo)


def case_job(args):
    seed, build, rules, passes = args
    draw = case_draw(seed)
    num_ant = ws.BUILDS[build][0]
    paths = unit_gains(np.random.default_rng(seed), 2)
    stim = ws.stimulus(CASE, num_ant, paths, CASE_SNRS, seed, cfo=draw["cfo"])
    out = dict(alone=run(stim, CASE, build, 1), release=run(stim, CASE, build, 3))
    for name, rule in rules.items():
        out[name] = run(stim, CASE, build, 3, rule, passes)
    return (seed, build, draw["cfo"]), out


def case_flags(res, name):
    alone, got = res["alone"], res[name]
    flags = []
    if alone["snr"] is None or got["snr"] is None or got["snr"] < alone["snr"]:
        flags.append("T1")
    if got["noisi"] > alone["noisi"] + ws.COUNT_MARGIN or \
            got["taken"] < alone["taken"] - ws.COUNT_MARGIN:
        flags.append("T2")
    return flags


def loop_job(args):
    seed, rules, passes = args
    sc = ws.draw_loop(seed)
    cfg, stim = ws.loop_stimulus(sc)
    used = (1 << sc["used"]) - 1
    out = dict(alone=run(stim, cfg, sc["build"], 1), release=run(stim, cfg, sc["build"], used))
    off = (0,) + (40,) * (ws.BUILDS[sc["build"]][0] - 1)
    out["front"] = ws.summary(ws.run(stim, cfg, sc["build"], used, acq_weights=off,
                                     sbc_weights=off))
    for name, rule in rules.items():
        out[name] = run(stim, cfg, sc["build"], used, rule, passes)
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
                    and (res[name]["keys"] != res["release"]["keys"]
                         or res[name]["snr"] != res["release"]["snr"]))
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
            cells.append(f"{fmt(got['snr'])} {got['noisi']:2d} {got['taken']:2d}{mark[:2]:>2s}")
        print(f"  {seed:5d} {build:6s} {cfo:+6.3f} " + " ".join(f"{c:>13s}" for c in cells))


def case_counts(results, name):
    counts = dict(T1=0, T2=0)
    for _, res in results:
        for flag in case_flags(res, name):
            counts[flag] += 1
    return counts


def print_counts(case, loop, names):
    cols = list(CASE_CRITERIA) + list(SET_CRITERIA) + ["L2B"]
    print("  " + f"{'design':36s}" + " ".join(f"{c:>4s}" for c in cols))
    for name in ["release"] + list(names):
        counts = case_counts(case, name)
        if name == "release":
            bad = dict(ws.loop_violations(loop, name)[0])
            bad["L2B"] = ws.loop_violations(loop, name)[2]
            bad["E1"] = 0
        else:
            bad = set_violations(loop, name)[0]
        counts.update(bad)
        print("  " + f"{name[:36]:36s}" + " ".join(f"{counts[c]:4d}" for c in cols))


def print_classes(loop, names):
    print(f"  {'class':8s} {'draws':>5s} " + " ".join(f"{n[:16]:>22s}" for n in
                                                     ["release"] + list(names)))
    for kind in CLASSES:
        row = [r for r in loop if r[0]["kind"] == kind]
        cells = []
        for name in ["release"] + list(names):
            diffs = [res[name]["snr"] - res["alone"]["snr"] for _, res in row
                     if res["alone"]["snr"] is not None and res[name]["snr"] is not None]
            cells.append(f"{np.mean(diffs):+6.2f} {min(diffs):+6.2f}" if diffs else "-")
        print(f"  {kind:8s} {len(row):5d} " + " ".join(f"{c:>22s}" for c in cells))


# -----------------------------------------------------------------------------
# Parts
# -----------------------------------------------------------------------------
# Chosen on the selection printout: fewest T1 misses, then fewest L1 to L4
# misses in all, then fewest E1, then the design with fewest parts (a held
# vector needs no estimator output). Two designs tie at T1 3, and of those
# the held vector with c 3 and the dead band has E1 0.
CHOSEN = "acq 3rms dead 1 / held"


def part(label, case_seeds, loop_seeds, rules, jobs, passes=PASSES):
    start = time.time()
    case = pool_map(case_job, [(s, b, rules, passes) for s in case_seeds
                               for b in ("small", "large")], jobs)
    loop = pool_map(loop_job, [(s, rules, passes) for s in loop_seeds], jobs)
    print(f"{label}: listed case seeds {case_seeds.start} to {case_seeds.stop - 1}, "
          f"loop seeds {loop_seeds.start} to {loop_seeds.stop - 1}, {passes} passes, "
          f"delay {DELAY} symbols ({time.time() - start:.0f} s)")
    print("  Listed case: SNR (dB), NOISI regions, taken CFO estimates, criteria missed")
    print_case(case, rules)
    print("  Criteria missed (T over case runs, L and E over loop draws)")
    print_counts(case, loop, rules)
    print("  SNR minus antenna 0 alone by class (mean, worst)")
    print_classes(loop, rules)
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
