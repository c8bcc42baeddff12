# =============================================================================
# wts_study.py : SNR-aware antenna weights with a relative rest level
# =============================================================================
"""SNR-aware antenna weights of acquisition and the correlator, formed on
each group's own sums, with every antenna that shows no signal placed a
fixed number of steps below the best live antenna and, as an option,
antennas far below the best one left out. Criteria are fixed below before any draw is run. The
constants are chosen on the selection draws alone, and the chosen design is
then run once on the target draws. Model only, no simulator.
"""

import argparse
import itertools
import os
import sys
import time
from multiprocessing import Pool

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import weight_sets as ws  # noqa: E402
from weight_sets import CLASSES, lm  # noqa: E402
from test_top_tracking import Config, unit_gains  # noqa: E402

# -----------------------------------------------------------------------------
# Draws
# -----------------------------------------------------------------------------
SELECTION = range(93000, 93200)
SELECTION_CASE = range(93500, 93512)
TARGET = range(98000, 98200)
TARGET_CASE = range(98500, 98512)
CASE = Config(n=256, l=32, b=8, d=12, bits=6, k=6)
CASE_SNRS = (24.0, 4.0)

# -----------------------------------------------------------------------------
# Criteria
# -----------------------------------------------------------------------------
# T1  listed case, both builds: SNR with both antennas >= strong antenna alone,
#     no margin, in every realization, with and without a carrier offset
# T2  listed case: NOISI regions <= alone + COUNT_MARGIN and taken CFO
#     estimates >= alone - COUNT_MARGIN
# L1 to L4, A1 to A4 as weight_sets.py counts them (margins there)
# L2B L2 realizations in which the front end on antenna 0 alone also loses,
#     reported beside L2 and never subtracted from it
# A3  counts the pulse streams with a run reported, and the coherent-antenna
#     streams in which the DC share loses a preamble that the same search
#     without the share finds
CASE_CRITERIA = ("T1", "T2")
SET_CRITERIA = ("A1", "A2", "A3", "A4", "L1", "L2", "L3", "L4")

# rule of make study-weights, run beside the chosen design on the target draws
ROUND2 = lm.WeightRule(form="snr", floor=8, nearest=True, energy="mean", debias=True, rest=1)


def candidates():
    """Designs compared on the selection draws: (rule, DC share)."""
    rules = []
    for out, share in itertools.product((None, 5, 7), ("total", "both")):
        rules.append((lm.WeightRule(form="snr", floor=8, nearest=True, energy="mean",
                                    debias=True, relative=8, lag=0, out=out), share))
    return rules


def design(rule, share):
    return dict(acq_weights=rule, sbc_weights="acq", sbc_round=True, dc_share=share)


def name_of(rule, share):
    return f"{rule.label()} {share}"


def fmt(value, spec=".2f"):
    return "-" if value is None else format(value, spec)


# -----------------------------------------------------------------------------
# Listed case
# -----------------------------------------------------------------------------
def case_draw(seed):
    rng = np.random.default_rng([seed, 3])
    cfo = 0.0 if seed % 2 == 0 else float(rng.uniform(-0.9, 0.9))
    return dict(seed=seed, cfo=cfo)


def case_job(args):
    seed, build, designs = args
    draw = case_draw(seed)
    num_ant = ws.BUILDS[build][0]
    paths = unit_gains(np.random.default_rng(seed), 2)
    stim = ws.stimulus(CASE, num_ant, paths, CASE_SNRS, seed, cfo=draw["cfo"])
    out = dict(alone=ws.summary(ws.run(stim, CASE, build, 1)),
               release=ws.summary(ws.run(stim, CASE, build, 3)))
    for name, (rule, share) in designs.items():
        out[name] = ws.summary(ws.run(stim, CASE, build, 3, **design(rule, share)))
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


def run_case(seeds, designs, jobs):
    tasks = [(seed, build, designs) for seed in seeds for build in ("small", "large")]
    with Pool(jobs) as pool:
        return pool.map(case_job, tasks, chunksize=1)


# -----------------------------------------------------------------------------
# Sets
# -----------------------------------------------------------------------------
def loop_eval(sc, designs):
    out = ws.loop_eval(sc, {})
    cfg, stim = ws.loop_stimulus(sc)
    used = (1 << sc["used"]) - 1
    for name, (rule, share) in designs.items():
        out[name] = ws.summary(ws.run(stim, cfg, sc["build"], used, **design(rule, share)))
    return out


def acq_eval(sc, designs):
    r_i, r_q, t0s = ws.acq_stream(sc)
    n, l, thresh = sc["n"], sc["l"], int(sc["thresh"] * 65536)
    runs = dict(alone=(r_i[:, :1], r_q[:, :1], None, "total"), release=(r_i, r_q, None, "total"))
    for name, (rule, share) in designs.items():
        runs[name] = (r_i, r_q, rule, share)
    out = {}
    for name, (s_i, s_q, rule, share) in runs.items():
        found = ws.search(s_i, s_q, n, l, thresh, rule, dc_share=share)
        out[name] = ws.score_found(found, t0s, n, sc["cfo"])
        if sc["kind"] == "coherent" and name != "alone":
            free = ws.search(s_i, s_q, n, l, thresh, rule, dc=False, dc_share=share)
            out[name]["dc_rejected"] = ws.score_found(free, t0s, n, sc["cfo"])["missed"] < \
                out[name]["missed"]
    return out


def noise_eval(sc, designs):
    rng = np.random.default_rng(sc["stream_seed"])
    n, total = sc["n"], 33 * sc["n"]
    levels = 300.0 * 10 ** (np.array(sc["louder"]) / 20)
    r_i = np.clip(np.round(rng.normal(0, 1, (total, sc["ants"])) * levels), -32768, 32767)
    r_q = np.clip(np.round(rng.normal(0, 1, (total, sc["ants"])) * levels), -32768, 32767)
    thresh = int(sc["thresh"] * 65536)
    out = dict(release=len(ws.search(r_i, r_q, n, n // 8, thresh)))
    for name, (rule, share) in designs.items():
        out[name] = len(ws.search(r_i, r_q, n, n // 8, thresh, rule, dc_share=share))
    return out


def set_job(args):
    seed, designs = args
    sc_loop, sc_acq, sc_noise = ws.draw_loop(seed), ws.draw_acq(seed), ws.draw_noise(seed)
    return ((sc_loop, loop_eval(sc_loop, designs)), (sc_acq, acq_eval(sc_acq, designs)),
            (sc_noise, noise_eval(sc_noise, designs)))


def run_set(seeds, designs, jobs):
    with Pool(jobs) as pool:
        triples = pool.map(set_job, [(seed, designs) for seed in seeds], chunksize=1)
    return tuple([t[k] for t in triples] for k in range(3))


def set_violations(sets, name):
    loop, acq, noise = sets
    bad_loop, diffs, after = ws.loop_violations(loop, name)
    bad_acq, _ = ws.acq_violations(acq, name, noise)
    bad = {**bad_loop, **bad_acq}
    bad["L2B"] = after
    return bad, diffs


# -----------------------------------------------------------------------------
# Parts
# -----------------------------------------------------------------------------
def print_case(results, names, label):
    print(f"  {label}: SNR (dB), NOISI regions and taken CFO estimates")
    print(f"  {'seed':>5s} {'build':6s} {'CFO':>6s} {'alone':>14s} {'release':>14s} "
          + " ".join(f"{n[:14]:>14s}" for n in names))
    for (seed, build, cfo), res in results:
        cells = []
        for key in ["alone", "release"] + list(names):
            got = res[key]
            mark = "".join(case_flags(res, key)) if key not in ("alone",) else ""
            cells.append(f"{fmt(got['snr'], '6.2f')} {got['noisi']:2d} {got['taken']:2d}"
                         f"{mark[:2]:>2s}")
        print(f"  {seed:5d} {build:6s} {cfo:+6.3f} " + " ".join(f"{c:>14s}" for c in cells))


def case_counts(results, name):
    counts = dict(T1=0, T2=0)
    for _, res in results:
        for flag in case_flags(res, name):
            counts[flag] += 1
    return counts


def part_select(jobs):
    designs = {f"D{k}": d for k, d in enumerate(candidates())}
    start = time.time()
    case = run_case(SELECTION_CASE, designs, jobs)
    sets = run_set(SELECTION, designs, jobs)
    print(f"Selection draws: sets seeds {SELECTION.start} to {SELECTION.stop - 1}, listed case "
          f"seeds {SELECTION_CASE.start} to {SELECTION_CASE.stop - 1} "
          f"({time.time() - start:.0f} s)")
    for key, (rule, share) in designs.items():
        print(f"  {key}  {name_of(rule, share)}")
    print_case(case, list(designs), "Listed case, selection draws")
    print(f"  {'design':6s} " + " ".join(f"{k:>3s}" for k in CASE_CRITERIA + SET_CRITERIA)
          + f" {'L2B':>4s} {'sum':>4s} {'mean':>6s} {'worst':>6s}")
    ranked = []
    for key in ["release"] + list(designs):
        bad, diffs = set_violations(sets, key)
        cc = case_counts(case, key)
        values = [v for kind in CLASSES if kind != "equal" for v in diffs[kind]]
        total = sum(cc.values()) + sum(bad.get(k, 0) for k in SET_CRITERIA)
        mean = float(np.mean(values)) if values else float("-inf")
        if key != "release":
            share = designs[key][1]
            ranked.append((sum(cc.values()), total, -mean, share != "both", key))
        print(f"  {key:6s} " + " ".join(f"{cc[k]:3d}" for k in CASE_CRITERIA) + " "
              + " ".join(f"{bad.get(k, 0):3d}" for k in SET_CRITERIA)
              + f" {bad['L2B']:4d} {total:4d} {fmt(mean, '+6.2f')} "
              f"{fmt(min(values) if values else None, '+6.2f')}")
    ranked.sort()
    print(f"  ranked by case misses, then all misses, then unequal-class mean, then the "
          f"per-antenna DC share before the weighted one: {', '.join(r[4] for r in ranked)}")
    print(f"  chosen: {ranked[0][4]}")


def chosen_design():
    rule = lm.WeightRule(form="snr", floor=8, nearest=True, energy="mean", debias=True,
                         relative=8, lag=0, out=CHOSEN_OUT)
    return rule, CHOSEN_SHARE


# Taken from the printout of the part select and fixed before the part target
CHOSEN_OUT = None
CHOSEN_SHARE = "both"


def part_target(jobs):
    if CHOSEN_SHARE is None:
        raise SystemExit("no design chosen yet: run the part select first")
    designs = dict(chosen=chosen_design(), round2=(ROUND2, "antenna"))
    start = time.time()
    case = run_case(TARGET_CASE, designs, jobs)
    sets = run_set(TARGET, designs, jobs)
    rule, share = designs["chosen"]
    print(f"Target draws: sets seeds {TARGET.start} to {TARGET.stop - 1}, listed case seeds "
          f"{TARGET_CASE.start} to {TARGET_CASE.stop - 1}, design {name_of(rule, share)}; "
          f"round2 is the rule of make study-weights ({time.time() - start:.0f} s)")
    print_case(case, ["chosen", "round2"], "Listed case, target draws")
    for key in ("release", "chosen", "round2"):
        bad, diffs = set_violations(sets, key)
        cc = case_counts(case, key)
        print(f"  {key:8s} " + ", ".join(f"{k} {cc[k]}" for k in CASE_CRITERIA) + ", "
              + ", ".join(f"{k} {bad.get(k, 0)}" for k in SET_CRITERIA + ("L2B",)))
    loop = sets[0]
    print("  Loop: SNR minus antenna 0 alone (dB) per class, chosen / release")
    for kind in CLASSES:
        rows = [res for sc, res in loop if sc["kind"] == kind]
        d = {k: [r[k]["snr"] - r["alone"]["snr"] for r in rows
                 if r[k]["snr"] is not None and r["alone"]["snr"] is not None]
             for k in ("chosen", "release")}
        print(f"  {kind:8s} {len(rows):4d} mean {fmt(np.mean(d['chosen']) if d['chosen'] else None, '+6.2f')}"
              f" / {fmt(np.mean(d['release']) if d['release'] else None, '+6.2f')}  worst "
              f"{fmt(min(d['chosen']) if d['chosen'] else None, '+6.2f')} / "
              f"{fmt(min(d['release']) if d['release'] else None, '+6.2f')}")
    print("  Realizations that violate L2, L3 or L4 with the chosen design: SNR, NOISI, CFO of "
          "alone, release, front end on antenna 0 alone, chosen")
    for sc, res in loop:
        got = ws.loop_flags(res, "chosen")
        if not got:
            continue
        cells = " | ".join(f"{fmt(res[k]['snr'], '6.2f')} {res[k]['noisi']:2d} {res[k]['taken']:2d}"
                           for k in ("alone", "release", "front", "chosen"))
        print(f"    {'/'.join(got):8s} {sc['seed']} {sc['kind']:8s} {sc['build']:6s} best "
              f"{sc['best']:5.1f} drift {sc['drift'] * 1e6:+4.0f} ppm | {cells} "
              f"u {list(res['chosen']['shifts'] or [])}")


def part_causes(jobs):
    """Single-draw evidence for the lag and the hold of the shifts, and the
    lock count of the DC share on unweighted D, on selection draws."""
    seed, build = 93501, "small"
    draw = case_draw(seed)
    paths = unit_gains(np.random.default_rng(seed), 2)
    stim = ws.stimulus(CASE, 2, paths, CASE_SNRS, seed, cfo=draw["cfo"])
    alone = ws.run(stim, CASE, build, 1)
    base = alone["out"]["found"]
    print(f"Causes, selection draw {seed} ({build}, CFO {draw['cfo']:+.3f}): SNR, reference group "
          f"against alone, coarse CFO against alone (subcarrier), shifts")
    print(f"  alone      {fmt(alone['snr'])} dB, reference group {base['ref_time']}")
    for label, lag, hold in (("lag 3", 3, False), ("lag 3 held", 3, True), ("lag 0", 0, False)):
        rule = lm.WeightRule(form="snr", floor=8, nearest=True, energy="mean", debias=True,
                             relative=8, lag=lag, hold=hold)
        res = ws.run(stim, CASE, build, 3, **design(rule, "both"))
        found = res["out"]["found"]
        error = lm.signed(found["inc"] - base["inc"], 32) * CASE.n / 2 ** 32
        print(f"  {label:10s} {fmt(res['snr'])} dB, reference group {found['ref_time']} "
              f"({found['ref_time'] - base['ref_time']:+d}), CFO {error:+.4f}, u {found['shifts']}")
    rule = lm.WeightRule(form="snr", floor=8, nearest=True, energy="mean", debias=True,
                         relative=8, lag=0)
    seeds = SELECTION[:40]
    with Pool(jobs) as pool:
        rows = pool.map(share_job, [(seed, rule) for seed in seeds])
    print(f"  DC share on the unweighted D against the weighted R, selection seeds {seeds.start} "
          f"to {seeds.stop - 1}: locks lost where antenna 0 alone locks, unweighted D "
          f"{sum(r[0] for r in rows)}, weighted D {sum(r[1] for r in rows)}")


def share_job(args):
    seed, rule = args
    sc = ws.draw_loop(seed)
    cfg, stim = ws.loop_stimulus(sc)
    used = (1 << sc["used"]) - 1
    alone = ws.run(stim, cfg, sc["build"], 1)["out"] is not None
    lost = []
    for share in ("unweighted", "total"):
        got = ws.run(stim, cfg, sc["build"], used, **design(rule, share))["out"] is not None
        lost.append(int(alone and not got))
    return lost


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--part", action="append", choices=["causes", "select", "target"])
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    start = time.time()
    parts = dict(causes=part_causes, select=part_select, target=part_target)
    for part in args.part or ["select", "target"]:
        parts[part](args.jobs)
    print(f"{time.time() - start:.0f} s")


if __name__ == "__main__":
    main()
