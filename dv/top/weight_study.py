# =============================================================================
# weight_study.py : antenna weights of acquisition and correlator
# =============================================================================
"""Antenna weight rules of acquisition and the correlator against the release
sums, in the closed-loop model (loop_model.py) and the acquisition model.

The constants of each round's rule were taken from its selection run alone,
and the rule was then run once on that round's target set. Selection and
target sets are drawn alike by weight_sets.py, and no test uses their seeds.
Model only, no simulator.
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

SELECTION = range(91000, 91200)
TARGETS = {1: range(97000, 97200), 2: range(97200, 97400)}
RELEASE_BASE = 97500
CASE = Config(n=256, l=32, b=8, d=12, bits=6, k=6)
CASE_SEED = 1101

CHOSEN = {1: lm.WeightRule(form="snr", floor=8, nearest=True, energy="mean", debias=True),
          2: lm.WeightRule(form="snr", floor=8, nearest=True, energy="mean", debias=True,
                           rest=1)}

# Criteria counted in the ranking of each round. A4 came in with round 2.
CRITERIA = {1: ("A1", "A2", "A3", "L1", "L2", "L3", "L4"),
            2: ("A1", "A2", "A3", "A4", "L1", "L2", "L3", "L4")}


def candidates(round_):
    """Weight rules compared on the selection set in each round."""
    rules = []
    if round_ == 1:
        for form, p_floor, debias in (("noise", None, False), ("snr", None, False),
                                      ("snr", 4, False), ("snr", None, True)):
            for floor, nearest, energy in itertools.product((8, 10, 12), (False, True),
                                                            ("mean", "max")):
                rules.append(lm.WeightRule(form=form, floor=floor, nearest=nearest,
                                           energy=energy, p_floor=p_floor, debias=debias))
    else:
        rules.append(CHOSEN[1])
        for rest, floor, nearest in itertools.product((0, 1), (8, 10), (False, True)):
            rules.append(lm.WeightRule(form="snr", floor=floor, nearest=nearest, energy="mean",
                                       debias=True, rest=rest))
    return rules


def fmt(value, spec=".2f"):
    return "-" if value is None else format(value, spec)


# -----------------------------------------------------------------------------
# Listed case
# -----------------------------------------------------------------------------
def case_stimulus(num_ant):
    paths = unit_gains(np.random.default_rng(CASE_SEED), 2)
    return ws.stimulus(CASE, num_ant, paths, (24.0, 4.0), CASE_SEED)


def increments(result, count=12):
    return [e.data["inc"] for e in result["loop"].events if e.kind == "bound"][:count]


def part_case(rule):
    """The listed case on each build: release, attribution and proposed rule."""
    rows = [("strong antenna alone", 1, {}),
            ("both, release", 3, {}),
            ("both, CFO sum of antenna 0 alone", 3, dict(sbc_cfo_weights=(0, 40))),
            ("both, timing sums of antenna 0 alone", 3,
             dict(sbc_weights=(0, 40), sbc_cfo_weights=None)),
            ("both, correlator on antenna 0 alone", 3, dict(sbc_weights=(0, 40))),
            ("both, acquisition on antenna 0 alone", 3, dict(acq_weights=(0, 40))),
            ("both, proposed", 3, ws.proposed(rule))]
    print(f"Case: 24 dB and 4 dB antennas, N 256, L 32, 64-QAM (top/combining_noisy_antenna), "
          f"rule {rule.label()}")
    print(f"  {'run':40s} {'build':6s} {'SNR':>6s} {'wrong':>5s} {'NOISI':>5s} {'CFO':>4s}  "
          "acq u   NCO increments at the first 8 symbol bounds")
    for build in ("small", "large"):
        num_ant = ws.BUILDS[build][0]
        stim = case_stimulus(num_ant)
        for label, ant_en, rules in rows:
            rules = {k: (tuple(v) + (0,) * (num_ant - 2) if isinstance(v, tuple) else v)
                     for k, v in rules.items()}
            res = ws.run(stim, CASE, build, ant_en, **rules)
            got = ws.summary(res)
            print(f"  {label:40s} {build:6s} {fmt(res['snr']):>6s} {res['wrong']:5d} "
                  f"{got['noisi']:5d} {got['taken']:4d}  {list(got['shifts'][:2])}  "
                  f"{increments(res, 8)}")


# -----------------------------------------------------------------------------
# Release figures
# -----------------------------------------------------------------------------
RELEASE_LOOP = [("noisier", 20.0), ("quiet", None), ("weak", 20.0), ("dead", None)]


def release_loop_job(args):
    kind, offset, build, best, seed = args
    others = 1 if build == "small" else 3
    sc = ws.draw_loop(seed, kind=kind, build=build, best=best, others=others, offset=offset)
    return (kind, build, best), ws.loop_eval(sc, {})


def release_acq_job(args):
    kind, ants, snr, thresh, n, l, seed = args
    sc = ws.draw_acq(seed, kind=kind, ants=ants, snr=snr, thresh=thresh, n=n, l=l)
    sc["multipath"] = False
    return (kind, ants, snr, thresh), ws.acq_eval(sc, {})


def part_release(jobs, reps):
    """The release design on the cases of a weak best antenna: antenna 0 at
    6, 8 and 10 dB per subcarrier with one (small build) or three (large
    build) other antennas that are 20 dB noisier, silent with 20 dB less
    noise, 20 dB weaker at equal noise or silent at equal noise, carrier
    offset within ±0.9 subcarrier; and the acquisition model at 5 and 7 dB
    in the time domain."""
    tasks = []
    seed = RELEASE_BASE
    for (kind, offset), build, best in itertools.product(RELEASE_LOOP, ("small", "large"),
                                                         (6.0, 8.0, 10.0)):
        for _ in range(reps):
            tasks.append((kind, offset, build, best, seed))
            seed += 1
    with Pool(jobs) as pool:
        loop = pool.map(release_loop_job, tasks)
    print(f"Release, closed loop, seeds {RELEASE_BASE} to {seed - 1}: N 256, L 32, K 6, QPSK, "
          f"{reps} realizations per row; SNR minus antenna 0 alone (dB), locks, NOISI regions "
          "and taken CFO estimates summed over the row")
    print(f"  {'others':8s} {'build':6s} {'best':>4s} {'mean':>6s} {'worst':>6s} "
          f"{'locks':>9s} {'NOISI':>11s} {'CFO taken':>11s}")
    rows = {}
    for key, res in loop:
        rows.setdefault(key, []).append(res)
    for (kind, build, best), results in rows.items():
        diffs = [r["release"]["snr"] - r["alone"]["snr"] for r in results
                 if r["release"]["snr"] is not None and r["alone"]["snr"] is not None]
        locks = (sum(r["release"]["found"] for r in results),
                 sum(r["alone"]["found"] for r in results))
        noisi = (sum(r["release"]["noisi"] for r in results),
                 sum(r["alone"]["noisi"] for r in results))
        taken = (sum(r["release"]["taken"] for r in results),
                 sum(r["alone"]["taken"] for r in results))
        mean = np.mean(diffs) if diffs else None
        worst = min(diffs) if diffs else None
        print(f"  {kind:8s} {build:6s} {best:4.0f} {fmt(mean, '+6.2f'):>6s} "
              f"{fmt(worst, '+6.2f'):>6s} {locks[0]:4d}/{locks[1]:<4d} "
              f"{noisi[0]:5d}/{noisi[1]:<5d} {taken[0]:5d}/{taken[1]:<5d}")
    print("  (release/alone in the last three columns)")

    tasks = []
    seed = RELEASE_BASE + 500
    for kind, ants, snr, thresh in itertools.product(("noisier", "quiet", "weak", "dead"), (2, 4),
                                                     (5.0, 7.0), (0.25, 0.5)):
        for n, l in ((256, 8), (256, 64), (1024, 32)):
            for _ in range(reps):
                tasks.append((kind, ants, snr, thresh, n, l, seed))
                seed += 1
    with Pool(jobs) as pool:
        acq = pool.map(release_acq_job, tasks)
    print(f"Release, acquisition model, seeds {RELEASE_BASE + 500} to {seed - 1}: N 256 (L 8, "
          f"64) and N 1,024 (L 32), {reps} streams of two preambles each, time-domain SNR; "
          "preambles missed and found references below the correlator floor")
    print(f"  {'others':8s} {'ants':>4s} {'SNR':>4s} {'Ta':>5s} {'missed':>13s} "
          f"{'below floor':>13s}")
    cells = {}
    for key, res in acq:
        cell = cells.setdefault(key, dict(runs=0, rel=0, alone=0, rel_low=0, alone_low=0))
        cell["runs"] += res["release"]["runs"]
        cell["rel"] += res["release"]["missed"]
        cell["alone"] += res["alone"]["missed"]
        cell["rel_low"] += res["release"]["low"]
        cell["alone_low"] += res["alone"]["low"]
    for (kind, ants, snr, thresh), cell in cells.items():
        print(f"  {kind:8s} {ants:4d} {snr:4.0f} {thresh:5.2f} "
              f"{cell['rel']:3d}/{cell['alone']:<3d} of {cell['runs']:3d} "
              f"{cell['rel_low']:5d}/{cell['alone_low']:<5d}")
    print("  (release/antenna 0 alone)")


# -----------------------------------------------------------------------------
# Selection and target
# -----------------------------------------------------------------------------
def set_job(args):
    seed, rules = args
    sc_loop = ws.draw_loop(seed)
    sc_acq = ws.draw_acq(seed)
    sc_noise = ws.draw_noise(seed)
    return ((sc_loop, ws.loop_eval(sc_loop, rules)), (sc_acq, ws.acq_eval(sc_acq, rules)),
            (sc_noise, ws.noise_eval(sc_noise, rules)))


def run_set(seeds, rules, jobs):
    with Pool(jobs) as pool:
        triples = pool.map(set_job, [(seed, rules) for seed in seeds], chunksize=1)
    return tuple([t[k] for t in triples] for k in range(3))


def violations(sets, name):
    loop, acq, noise = sets
    bad_loop, diffs, after = ws.loop_violations(loop, name)
    bad_acq, _ = ws.acq_violations(acq, name, noise)
    return {**bad_loop, **bad_acq}, diffs, after


def unequal_mean(diffs):
    values = [v for kind in CLASSES if kind != "equal" for v in diffs[kind]]
    return float(np.mean(values)) if values else float("-inf")


def part_select(jobs, round_):
    rules = {rule.label(): rule for rule in candidates(round_)}
    start = time.time()
    sets = run_set(SELECTION, rules, jobs)
    loop, acq, noise = sets
    counted = CRITERIA[round_]
    print(f"Selection round {round_}, seeds {SELECTION.start} to {SELECTION.stop - 1}: "
          f"violations of the criteria and SNR minus antenna 0 alone (dB) over the unequal "
          f"classes ({time.time() - start:.0f} s)")
    print_classes(loop, acq)
    print(f"  {'rule':44s} " + " ".join(f"{k:>3s}" for k in counted) +
          f" {'sum':>4s} {'mean':>6s} {'worst':>6s} {'L2 after FFT':>12s}")
    ranked = []
    for name in ["release", "front"] + list(rules):
        if name == "front":
            bad, diffs, after = violations((loop, [], []), name)
        else:
            bad, diffs, after = violations(sets, name)
        values = [v for kind in CLASSES if kind != "equal" for v in diffs[kind]]
        total = sum(bad.get(k, 0) for k in counted)
        if name not in ("release", "front"):
            ranked.append((total, -unequal_mean(diffs), name))
        print(f"  {name:44s} " + " ".join(f"{bad.get(k, 0):3d}" for k in counted) +
              f" {total:4d} {fmt(np.mean(values) if values else None, '+6.2f'):>6s} "
              f"{fmt(min(values) if values else None, '+6.2f'):>6s} {after:12d}")
    print("  front: acquisition and correlator on antenna 0 alone, every used antenna enabled")
    if round_ > 1:
        print(f"  noise-only streams: runs reported by the release "
              f"{sum(r['release'] for _, r in noise)}")
    ranked.sort()
    print(f"  top: {ranked[0][2]}; then {', '.join(r[2].strip() for r in ranked[1:4])}")


def print_classes(loop, acq):
    counts = {kind: sum(sc["kind"] == kind for sc, _ in loop) for kind in CLASSES}
    streams = {}
    for sc, _ in acq:
        streams[sc["kind"]] = streams.get(sc["kind"], 0) + 1
    print("  realizations per class: " + ", ".join(f"{k} {v}" for k, v in counts.items()) +
          "; streams per class: " + ", ".join(f"{k} {v}" for k, v in sorted(streams.items())))


def part_target(jobs, round_):
    rule = CHOSEN[round_]
    seeds = TARGETS[round_]
    start = time.time()
    sets = run_set(seeds, dict(chosen=rule), jobs)
    loop, acq, noise = sets
    print(f"Target run {round_}, seeds {seeds.start} to {seeds.stop - 1}, rule {rule.label()} "
          f"({time.time() - start:.0f} s)")
    print_classes(loop, acq)
    print("  Loop: SNR minus antenna 0 alone (dB), locks and counts summed per class")
    print(f"  {'class':8s} {'runs':>4s} {'rule mean':>9s} {'worst':>6s} {'release mean':>12s} "
          f"{'worst':>6s} {'locks r/rel/a':>13s} {'NOISI r/rel/a':>17s} "
          f"{'CFO taken r/rel/a':>17s} {'u not 0':>7s}")
    for kind in CLASSES:
        rows = [res for sc, res in loop if sc["kind"] == kind]

        def diffs(name):
            return [r[name]["snr"] - r["alone"]["snr"] for r in rows
                    if r[name]["snr"] is not None and r["alone"]["snr"] is not None]

        def total(key):
            return "/".join(str(sum(r[name][key] for r in rows))
                            for name in ("chosen", "release", "alone"))
        d_rule, d_rel = diffs("chosen"), diffs("release")
        shifted = sum(bool(r["chosen"]["shifts"] and any(r["chosen"]["shifts"])) for r in rows)
        print(f"  {kind:8s} {len(rows):4d} {fmt(np.mean(d_rule) if d_rule else None, '+9.2f')} "
              f"{fmt(min(d_rule) if d_rule else None, '+6.2f')} "
              f"{fmt(np.mean(d_rel) if d_rel else None, '+12.2f')} "
              f"{fmt(min(d_rel) if d_rel else None, '+6.2f')} "
              f"{total('found'):>13s} {total('noisi'):>17s} {total('taken'):>17s} {shifted:7d}")
    print("  Acquisition model: preambles missed, extra runs and references below the floor")
    print(f"  {'class':8s} {'streams':>7s} {'missed r/rel/a':>14s} {'extra r/rel/a':>13s} "
          f"{'low r/rel/a':>11s} {'pos/bound':>9s} {'CFO':>6s}")
    for kind in CLASSES + ("pulses", "coherent"):
        rows = [(sc, res) for sc, res in acq if sc["kind"] == kind]
        if not rows:
            continue

        def total(key):
            return "/".join(str(sum(r[name][key] for _, r in rows))
                            for name in ("chosen", "release", "alone"))
        ratio = max(r["chosen"]["pos"] / (sc["n"] // 32 + 8) for sc, r in rows)
        cfo = max(r["chosen"]["cfo"] for _, r in rows)
        print(f"  {kind:8s} {len(rows):7d} {total('missed'):>14s} {total('extra'):>13s} "
              f"{total('low'):>11s} {ratio:9.2f} {cfo:6.4f}")
    for equal in (True, False):
        rows = [r for sc, r in noise if sc["equal"] == equal]
        print(f"  noise only, {'equal' if equal else 'unequal'} levels: {len(rows)} streams, "
              f"runs reported by the rule {sum(r['chosen'] for r in rows)}, release "
              f"{sum(r['release'] for r in rows)}")
    bad, diffs, after = violations(sets, "chosen")
    bad_rel, _, after_rel = violations(sets, "release")
    print("  Criteria violated (rule; release): " +
          ", ".join(f"{k} {bad[k]}; {bad_rel[k]}" for k in sorted(bad)) +
          f"; L2 realizations also below with the front end on antenna 0 alone {after}; "
          f"{after_rel}")
    print("  Realizations that violate L2, L3 or L4: SNR (dB), NOISI regions and taken CFO "
          "estimates of alone, release, front end on antenna 0 alone and rule")
    for sc, res in loop:
        got = ws.loop_flags(res, "chosen")
        if not got:
            continue
        cells = " | ".join(f"{fmt(res[k]['snr'], '6.2f')} {res[k]['noisi']:2d} {res[k]['taken']:2d}"
                           for k in ("alone", "release", "front", "chosen"))
        print(f"    {'/'.join(got):8s} {sc['seed']} {sc['kind']:8s} {sc['build']:6s} "
              f"best {sc['best']:5.1f} drift {sc['drift'] * 1e6:+4.0f} ppm | {cells} "
              f"u {list(res['chosen']['shifts'] or [])}")
    case_target(rule)


def case_target(rule):
    print(f"  Test stimulus (seed {CASE_SEED}): strong alone and both antennas with the rule")
    for build in ("small", "large"):
        stim = case_stimulus(ws.BUILDS[build][0])
        alone = ws.summary(ws.run(stim, CASE, build, 1))
        both = ws.summary(ws.run(stim, CASE, build, 3, **ws.proposed(rule)))
        ok = (both["snr"] is not None and alone["snr"] is not None
              and both["snr"] >= alone["snr"]
              and both["noisi"] <= alone["noisi"] + ws.COUNT_MARGIN
              and both["taken"] >= alone["taken"] - ws.COUNT_MARGIN)
        print(f"  {build:6s} alone {fmt(alone['snr'])} dB NOISI {alone['noisi']} CFO "
              f"{alone['taken']}; both {fmt(both['snr'])} dB NOISI {both['noisi']} CFO "
              f"{both['taken']} u {list(both['shifts'][:2])}; T1 {'met' if ok else 'violated'}")


# -----------------------------------------------------------------------------
# RTL trace
# -----------------------------------------------------------------------------
def part_rtl(path, build):
    """The loop model with the release rules against a probe_combining trace:
    estimates, NCO increments and window samples of both runs."""
    import pickle
    with open(path, "rb") as f:
        trace = pickle.load(f)
    stim = case_stimulus(ws.BUILDS[build][0])
    print(f"Loop model against the RTL trace {path}, {build} build")
    for name, ant_en in (("strong", 1), ("both", 3)):
        res = ws.run(stim, CASE, build, ant_en)
        rtl_est = [e[2:9] for e in trace[name]["log"] if e[0] == "est"]
        model_est = [(d["seq"], d["max"], d["isi"], d["end"], int(d["noisi"]),
                      int(d["cfo_ok"]), d["cfo_inc"])
                     for d in (e.data for e in res["loop"].events if e.kind == "est")]
        rtl_inc = [e[2] for e in trace[name]["log"] if e[0] == "inc"][1:]
        model_inc = []
        for value in increments(res, len(res["loop"].events)):
            if not model_inc or model_inc[-1] != value:
                model_inc.append(value)
        windows = trace[name]["windows"]
        same = sum(a[0] == b[0] and np.array_equal(np.asarray(a[1]), np.asarray(b[1]))
                   for a, b in zip(res["windows"], windows))
        count = min(len(rtl_est), len(model_est))
        print(f"  {name:6s} estimates equal {sum(a == b for a, b in zip(rtl_est, model_est))} "
              f"of {count}, increments equal "
              f"{sum(a == b for a, b in zip(rtl_inc, model_inc))} of "
              f"{min(len(rtl_inc), len(model_inc))}, windows equal {same} of {len(windows)}, "
              f"SNR RTL {trace[name]['snr'][0]} model {fmt(res['snr'])}")


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--part", action="append",
                        choices=["case", "release", "select", "target", "rtl"],
                        help="case: top/combining_noisy_antenna with attribution rows; "
                             "release: the release sums beside a weak best antenna; "
                             "select: the round's candidates on the selection set; "
                             "target: the round's rule on its target set and the case; "
                             "rtl: the loop model against a probe_combining.py trace")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--round", type=int, default=2, choices=sorted(TARGETS),
                        help="selection round, with its candidates, target set and rule")
    parser.add_argument("--reps", type=int, default=3,
                        help="realizations per row of the part release")
    parser.add_argument("--probe", help="trace of probe_combining.py for the part rtl")
    parser.add_argument("--build", default="small", choices=sorted(ws.BUILDS))
    args = parser.parse_args()
    parts = args.part or ["case", "select", "target"]
    start = time.time()
    if "rtl" in parts:
        part_rtl(args.probe, args.build)
    if "case" in parts:
        part_case(CHOSEN[args.round])
    if "release" in parts:
        part_release(args.jobs, args.reps)
    if "select" in parts:
        part_select(args.jobs, args.round)
    if "target" in parts:
        part_target(args.jobs, args.round)
    print(f"{time.time() - start:.0f} s")


if __name__ == "__main__":
    main()
