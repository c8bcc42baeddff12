# =============================================================================
# weight_study.py : antenna noise weights of acquisition and correlator
# =============================================================================
"""Runs the closed-loop model (loop_model.py) and the acquisition model with
and without the antenna weight shifts and prints one table per part.

The noisy-antenna case is the stimulus of top/combining_noisy_antenna. Every
other realization uses seeds from SEED_BASE on, which no test uses. Model
only, no simulator.
"""

import argparse
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import loop_model as lm  # noqa: E402  (puts the unit models on the path)
import acq_model as am  # noqa: E402
import scenario  # noqa: E402
from test_top_tracking import (Config, add_noise, constellation_snr,  # noqa: E402
                               frame_windows, sample_cycles, subcarrier_sigma, unit_gains)
from vzmodel import channel, rx  # noqa: E402
from vztop import HDL  # noqa: E402

SEED_BASE = 91000
BUILDS = {"small": (2, 11), "large": (4, 12)}
PROPOSED = dict(acq_weights="measured", sbc_weights="acq")
CASE = Config(n=256, l=32, b=8, d=12, bits=6, k=6)
FRAMES = 3


# -----------------------------------------------------------------------------
# Stimulus and scoring
# -----------------------------------------------------------------------------
def stimulus(cfg, num_ant, paths, snrs, seed):
    """Frames through paths, one noise level per connected antenna in dB per
    subcarrier, noise from the start of the lead-in, as the top-level tests
    add it."""
    connected = list(range(len(paths)))
    stim = scenario.build([cfg] * FRAMES, num_ant, connected, paths=paths, seed=seed)
    end = FRAMES * cfg.frame_len
    for number, (antenna, snr) in enumerate(zip(connected, snrs)):
        if snr is None:
            continue
        cycles = sample_cycles(stim, -stim.lead, end)
        add_noise(stim, *cycles, subcarrier_sigma(cfg, snr), [antenna], seed + 7 * number)
    return stim


def group_samples(stim, num_ant):
    """Samples of every antenna by group; antennas without strobes are zero."""
    rows = []
    for a in range(num_ant):
        picked = np.flatnonzero(stim.strobes.valid[:, a])
        rows.append((stim.strobes.i[picked, a], stim.strobes.q[picked, a]))
    count = max(len(i) for i, _ in rows)
    x_i = np.zeros((num_ant, count), dtype=np.int64)
    x_q = np.zeros((num_ant, count), dtype=np.int64)
    for a, (i, q) in enumerate(rows):
        x_i[a, :len(i)], x_q[a, :len(q)] = i, q
    return x_i, x_q


class Delivered:
    def __init__(self, symbol):
        self.seq = symbol.seq
        self.beats = symbol.beats
        self.users = [dict(abort=0)]


def run(stim, cfg, build, ant_en, **rules):
    """Combined SNR of frames 1 and 2 after lock, with the loop trace."""
    num_ant, log2_nmax = BUILDS[build]
    x_i, x_q = group_samples(stim, num_ant)
    loop = lm.Loop(x_i, x_q, cfg, lm.Settings(num_ant=num_ant, log2_nmax=log2_nmax,
                                              ant_en=ant_en, **rules))
    out = loop.run()
    if out is None:
        return dict(snr=None, wrong=None, loop=loop, out=None)
    windows = lm.captured(out["windows"])
    settings = rx.Settings(num_ant=num_ant, log2_nmax=log2_nmax, ant_en=ant_en,
                           tf_shift=HDL["RV_CE_TF_SHIFT"], noise_floor=HDL["RV_CE_NOISE_FLOOR"],
                           llr_scale=255, symbol_mode=1)
    symbols = [Delivered(s) for s in rx.Chain(settings).run(windows) if s.is_data]
    base = out["lock_frame"]
    snr, wrong, _ = constellation_snr(stim, frame_windows(windows, base, {1, 2}), symbols, base)
    return dict(snr=snr, wrong=wrong, loop=loop, out=out, windows=windows)


def increments(result, count=12):
    return [e.data["inc"] for e in result["loop"].events if e.kind == "bound"][:count]


def fmt(value):
    return "-" if value is None else f"{value:.2f}"


# -----------------------------------------------------------------------------
# Parts
# -----------------------------------------------------------------------------
def case_stimulus(num_ant):
    paths = unit_gains(np.random.default_rng(1101), 2)
    return stimulus(CASE, num_ant, paths, (24.0, 4.0), 1101)


def part_case(builds):
    """The listed case on each build: release, attribution and proposed rule."""
    rows = [("strong antenna alone", 1, {}),
            ("both, release", 3, {}),
            ("both, CFO sum of antenna 0 alone", 3, dict(sbc_cfo_weights=(0, 40))),
            ("both, timing sums of antenna 0 alone", 3,
             dict(sbc_weights=(0, 40), sbc_cfo_weights=None)),
            ("both, correlator on antenna 0 alone", 3, dict(sbc_weights=(0, 40))),
            ("both, acquisition on antenna 0 alone", 3, dict(acq_weights=(0, 40))),
            ("both, correlator with the estimator's u from symbol 8", 3,
             dict(sbc_weights="chest", chest_shifts=[0, 6], chest_from=8)),
            ("both, proposed", 3, PROPOSED)]
    print("Case: 24 dB and 4 dB antennas, N 256, L 32, 64-QAM (top/combining_noisy_antenna)")
    print(f"  {'run':56s} {'build':6s} {'SNR':>6s} {'wrong':>5s}  acq u   NCO increments "
          "at the first 12 symbol bounds")
    for build in builds:
        num_ant = BUILDS[build][0]
        stim = case_stimulus(num_ant)
        for label, ant_en, rules in rows:
            rules = dict(rules)
            if build == "large":
                rules = {k: (tuple(v) + (0, 0) if isinstance(v, tuple) else
                             list(v) + [0, 0] if isinstance(v, list) else v)
                         for k, v in rules.items()}
            res = run(stim, CASE, build, ant_en, **rules)
            found = res["out"]["found"]
            print(f"  {label:56s} {build:6s} {fmt(res['snr']):>6s} {res['wrong']:5d}  "
                  f"{found['shifts'][:2]}  {increments(res)}")


def part_heldout(count, build):
    """Realizations of the case with other channel phases and noise."""
    print(f"Held-out realizations of the case, {build} build, seeds {SEED_BASE} on: "
          "combined SNR minus strong antenna alone (dB)")
    num_ant = BUILDS[build][0]
    diffs = {"release": [], "proposed": []}
    for k in range(count):
        seed = SEED_BASE + k
        paths = unit_gains(np.random.default_rng(seed), 2)
        stim = stimulus(CASE, num_ant, paths, (24.0, 4.0), seed)
        alone = run(stim, CASE, build, 1)["snr"]
        for name, rules in (("release", {}), ("proposed", PROPOSED)):
            both = run(stim, CASE, build, 3, **rules)["snr"]
            diffs[name].append(None if both is None or alone is None else both - alone)
    for name, values in diffs.items():
        got = [v for v in values if v is not None]
        below = sum(v < 0 for v in got)
        print(f"  {name:9s} runs {len(got):3d}  below the strong antenna {below:3d}  "
              f"mean {np.mean(got):+.2f}  worst {min(got):+.2f}  best {max(got):+.2f}")


def part_weak(build, count):
    """Second antenna from far noisier to as good as the first (24 dB). The
    selection column takes every front-end estimate from antenna 0 alone with
    both antennas enabled, which separates the front end from the chain."""
    print(f"Second antenna beside 24 dB, {build} build, {count} realizations each from seed "
          f"{SEED_BASE + 500}: combined SNR minus strong antenna alone (dB), mean and worst")
    num_ant = BUILDS[build][0]
    select = dict(acq_weights=(0, 40), sbc_weights=(0, 40))
    print(f"  {'second':>7s} {'release':>14s} {'lost':>4s} {'proposed':>14s} {'below':>5s} "
          f"{'selection':>14s} {'below':>5s}  u")
    for weak in (-10.0, -4.0, 0.0, 4.0, 10.0, 17.0, 24.0):
        diffs = {"release": [], "proposed": [], "selection": []}
        lost = 0
        shifts = set()
        for k in range(count):
            seed = SEED_BASE + 500 + k
            paths = unit_gains(np.random.default_rng(seed), 2)
            stim = stimulus(CASE, num_ant, paths, (24.0, weak), seed)
            alone = run(stim, CASE, build, 1)["snr"]
            for name, rules in (("release", {}), ("proposed", PROPOSED), ("selection", select)):
                res = run(stim, CASE, build, 3, **rules)
                if res["snr"] is None:
                    lost += name == "release"
                    continue
                diffs[name].append(res["snr"] - alone)
                if name == "proposed":
                    shifts.add(res["out"]["found"]["shifts"][1])

        def cell(values):
            return (f"{np.mean(values):+6.2f} {min(values):+7.2f}" if values
                    else f"{'-':>6s} {'-':>7s}")
        print(f"  {weak:6.0f}  {cell(diffs['release'])} {lost:4d} {cell(diffs['proposed'])} "
              f"{sum(v < 0 for v in diffs['proposed']):5d} {cell(diffs['selection'])} "
              f"{sum(v < 0 for v in diffs['selection']):5d}  {sorted(shifts)}")


def part_equal(build, count):
    """Equal noise on both antennas: flat gains of 0.5 to 1.2 and the 15-path
    channel of the correlator tests."""
    print(f"Equal noise on two antennas, {build} build: runs whose windows differ "
          "from the release rule, and SNR (dB)")
    num_ant = BUILDS[build][0]
    cfg = Config(n=256, l=64, b=8, d=12, bits=4, k=4)
    for kind in ("flat gains", "15 paths"):
        for snr in (5.0, 15.0, 30.0):
            differ = 0
            snrs = []
            for k in range(count):
                seed = SEED_BASE + 1000 + 37 * k + int(snr)
                rng = np.random.default_rng(seed)
                paths = (scenario.flat_gains(rng, 2) if kind == "flat gains" else
                         scenario.test_paths(rng, 2, max_delay=48, trms=12.0))
                stim = stimulus(cfg, num_ant, paths, (snr, snr), seed)
                old = run(stim, cfg, build, 3)
                new = run(stim, cfg, build, 3, **PROPOSED)
                same = (len(old["windows"]) == len(new["windows"]) and all(
                    a[0] == b[0] and np.array_equal(a[1], b[1])
                    for a, b in zip(old["windows"], new["windows"])))
                differ += not same
                snrs.append((old["snr"], new["snr"]))
            worst = min((b - a for a, b in snrs if a is not None and b is not None), default=0.0)
            print(f"  {kind:10s} {snr:4.0f} dB  runs {count}  differ {differ}  "
                  f"SNR release {np.mean([a for a, _ in snrs]):.2f} proposed "
                  f"{np.mean([b for _, b in snrs]):.2f}  worst change {worst:+.2f}")


def part_rtl(path, build):
    """The loop model with the release rules against a probe_combining trace:
    estimates, NCO increments and window samples of both runs."""
    import pickle
    with open(path, "rb") as f:
        trace = pickle.load(f)
    stim = case_stimulus(BUILDS[build][0])
    print(f"Loop model against the RTL trace {path}, {build} build")
    for name, ant_en in (("strong", 1), ("both", 3)):
        res = run(stim, CASE, build, ant_en)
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
# Acquisition sweeps
# -----------------------------------------------------------------------------
def search(r_i, r_q, n, l, thresh, weighted, plateau=16):
    """Found events of a search over a stream of groups (groups, antennas)."""
    t_i, t_q = r_i.T.astype(np.int64), r_q.T.astype(np.int64)
    ants, total = t_i.shape
    sums = lm.antenna_sums(t_i, t_q, n, n, total)
    enabled = [True] * ants
    shifts = np.zeros((ants, total - n), dtype=np.int64)
    if weighted:
        measured = lm.noise_shifts_array(*sums[:4], 10, enabled)
        shifts = lm.delayed(measured, lm.Settings.weight_lag)
    pr, pi, ec, eh, *dc = lm.combine(sums, shifts, enabled)
    r = np.maximum(ec, eh)
    above, prm, pim = am.metric(pr, pi, r, thresh)
    rm = r >> np.maximum(0, am.bitlen(r) - am.NORM_W)
    flag = am.dc_flag(r, dc, np.full(r.size, n))
    times = np.arange(n, total)
    found, _ = am.run_logic(times, above, np.ones(times.size, bool), prm, pim, rm, plateau,
                            np.full(times.size, n), l, np.ones(times.size, bool), [], dc=flag)
    for f in found:
        f["shifts"] = [int(v) for v in shifts[:, f["ref_group"]]]
    return found


def part_acq(kind, seed):
    """Position and coarse CFO errors of the search, release and weighted,
    on the conditions of the acquisition bounds."""
    thresh = 0.25 if kind.endswith("Ta 0.25") else 0.5
    print(f"Acquisition, {kind.split(',')[0]}, Ta {thresh}, seed {seed}: 5 to 30 dB, CFO within "
          "0.9 subcarrier, two frames per stream")
    rng = np.random.default_rng(seed)
    stats = {}
    for n, ants in ((256, 2), (256, 4), (512, 2), (1024, 2), (1024, 4), (2048, 2), (4096, 4)):
        for l in (max(8, n // 32), n // 4):
            for snr in (5, 10, 20, 30):
                for _ in range(2):
                    cfo = float(rng.uniform(-0.9, 0.9))
                    lead = int(rng.integers(n, 2 * n))
                    paths = None
                    if kind.startswith("gains"):
                        paths = [np.array([g * np.exp(2j * np.pi * rng.random())])
                                 for g in rng.uniform(0.5, 1.2, ants)]
                    if kind == "15 paths" and l >= 32:
                        paths = [channel.exponential_pdp(rng, min(128, l), 12.0).impulse()
                                 for _ in range(ants)]
                    r_i, r_q, t0s = am.make_stream(n, l, 1, 2, lead, rng, snr, cfo, ants,
                                                   tail=n, paths=paths)
                    if kind == "noisier antennas":
                        std = 3000.0 / np.sqrt(10 ** (snr / 10)) * np.sqrt(99.0)
                        for a in range(1, ants):
                            for part in (r_i, r_q):
                                noisy = part[:, a] + rng.normal(0, std / np.sqrt(2), len(part))
                                part[:, a] = np.clip(np.round(noisy), -32768, 32767)
                    runs = [("release", r_i, r_q, False), ("weighted", r_i, r_q, True)]
                    if kind == "noisier antennas":
                        runs.append(("antenna 0", r_i[:, :1], r_q[:, :1], False))
                    for name, s_i, s_q, weighted in runs:
                        found = search(s_i, s_q, n, l, int(thresh * 65536), weighted)
                        st = stats.setdefault((n, name), dict(runs=0, missed=0, extra=0, pos=0,
                                                              cfo=0.0, over=0, shifted=0))
                        st["extra"] += max(0, len(found) - len(t0s))
                        for t0 in t0s:
                            st["runs"] += 1
                            near = [f for f in found if abs(lm.signed(f["pre"] - t0, 32)) <= n // 4]
                            if not near:
                                st["missed"] += 1
                                continue
                            f = min(near, key=lambda e: abs(lm.signed(e["pre"] - t0, 32)))
                            pos = abs(lm.signed(f["pre"] - t0, 32))
                            err = abs(lm.signed(f["inc"], 32) * n / 2 ** 32 - cfo)
                            st["pos"] = max(st["pos"], pos)
                            st["cfo"] = max(st["cfo"], err)
                            st["over"] += pos > n // 32 + 8 or err > 0.05
                            st["shifted"] += any(f["shifts"])
    print(f"  {'N':>5s} {'rule':9s} {'runs':>4s} {'missed':>6s} {'extra':>5s} {'position':>8s} "
          f"{'bound':>5s} {'CFO':>7s} {'over':>4s} {'u not 0':>7s}")
    for (n, name), st in sorted(stats.items()):
        print(f"  {n:5d} {name:9s} {st['runs']:4d} {st['missed']:6d} {st['extra']:5d} "
              f"{st['pos']:8d} {n // 32 + 8:5d} {st['cfo']:7.4f} {st['over']:4d} "
              f"{st['shifted']:7d}")


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--part", action="append",
                        choices=["case", "heldout", "weak", "equal", "acq", "rtl"])
    parser.add_argument("--runs", type=int, default=20)
    parser.add_argument("--probe", help="trace of probe_combining.py for the part rtl")
    parser.add_argument("--build", default="small", choices=sorted(BUILDS))
    parser.add_argument("--snr-floor", type=int, default=None,
                        help="c of the SNR-aware alternative weight instead of the rule")
    args = parser.parse_args()
    lm.SNR_RULE = args.snr_floor
    parts = args.part or ["case", "heldout", "weak", "equal", "acq"]
    start = time.time()
    if "rtl" in parts:
        part_rtl(args.probe, args.build)
    if "case" in parts:
        part_case(["small", "large"])
    if "heldout" in parts:
        part_heldout(args.runs, "small")
    if "weak" in parts:
        part_weak("small", max(1, args.runs // 2))
    if "equal" in parts:
        part_equal("small", max(1, args.runs // 5))
    if "acq" in parts:
        for k, kind in enumerate(("equal gains", "gains", "15 paths", "gains, Ta 0.25",
                                  "noisier antennas")):
            part_acq(kind, SEED_BASE + 2000 + k)
    print(f"{time.time() - start:.0f} s")


if __name__ == "__main__":
    main()
