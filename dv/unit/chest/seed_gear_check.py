#!/usr/bin/env python3
# =============================================================================
# seed_gear_check.py : first-frame slope gear against its own floor
# =============================================================================

import argparse
import itertools
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import seed_class_study as sc  # noqa: E402
import seed_gate_study as st  # noqa: E402

# held-out realizations, used by no study or test
CHECK_SET = 7395
FLOORS = {1: 10539, 2: 8519, 4: 6464}
DB = 1024 * math.log2(10) / 10
KS = (1, 2, 4, 5, 8, 16)


def s_db(s):
    return s / DB


def cell_noise(rng, n, dsp, ant, snr, trials=100):
    out = st.cell_seeds(rng, n, dsp, ant, snr, 1, (0, 0), "exponential", trials,
                        prefix_fixed=n // 8)
    return float(np.sqrt(np.mean(out["err"] ** 2) / 2)), float(np.median(out["s"]))


def loop_noise(rng, noise, gear, k, draws=400):
    """Rms rate entering the second frame and rms prediction error in the first, zero drift."""
    slope_gain, rate_gain = gear
    rates, preds = [], []
    for _ in range(draws):
        post = rate = 0.0
        for _ in range(k):
            error = -(post + rate)
            preds.append(error)
            measured = error + noise * rng.standard_normal()
            post = post + rate + slope_gain * measured
            rate += rate_gain * measured
        rates.append(rate)
    return float(np.sqrt(np.mean(np.square(rates)))), float(np.sqrt(np.mean(np.square(preds))))


# -----------------------------------------------------------------------------
# Rate noise by frame length
# -----------------------------------------------------------------------------
def by_frame_length():
    print("zero drift, rms rate entering the second frame (band-edge rad per symbol), "
          "release / gear, by K")
    print("N     D   ant  SNR   s dB   gear on  " + "".join(f"K {k:<2d}           " for k in KS))
    rng = np.random.default_rng([CHECK_SET, 1])
    for n, dsp, ant, snr in ((512, 24, 1, 5), (512, 24, 2, 5), (512, 24, 4, 5),
                             (512, 24, 4, 20), (256, 6, 2, 5), (4096, 12, 1, 5),
                             (4096, 12, 1, 35), (4096, 12, 2, 35)):
        noise, s = cell_noise(rng, n, dsp, ant, snr)
        on = s >= FLOORS[sc.CLASS_OF[ant]]
        row = []
        for k in KS:
            old, _ = loop_noise(rng, noise, sc.GEAR_RELEASE, k)
            new, _ = loop_noise(rng, noise, sc.GEAR_FIRST, k)
            row.append(f"{old:.4f}/{new:.4f}  ")
        print(f"{n:4d}  {dsp:2d}  {ant:3d}  {snr:3d}  {s_db(s):5.1f}  {str(on):7s}  "
              + "".join(row))


# -----------------------------------------------------------------------------
# Drift cases and the floor
# -----------------------------------------------------------------------------
DRIFT_CASES = (
    ("item 6, 2 ant", dict(n=256, dsp=12, num_ant=2, snr=None, prefix=64, ppm=400,
                           kind="exp16", k=16)),
    ("drift_schedule_moves, 2 ant", dict(n=256, dsp=6, num_ant=2, snr=None, prefix=32,
                                         ppm=400, kind="exp16", k=16)),
    ("drift_schedule_moves, 4 ant", dict(n=256, dsp=6, num_ant=4, snr=None, prefix=32,
                                         ppm=400, kind="exp16", k=16)),
    ("N 512, 1 ant, noiseless", dict(n=512, dsp=24, num_ant=1, snr=None, prefix=64,
                                     ppm=282, kind="short", k=5)),
    ("N 512, 2 ant, noiseless", dict(n=512, dsp=24, num_ant=2, snr=None, prefix=64,
                                     ppm=282, kind="short", k=5)),
    ("N 512, 2 ant, noiseless, 400", dict(n=512, dsp=24, num_ant=2, snr=None, prefix=64,
                                          ppm=400, kind="short", k=5)),
    ("item 5 large, K 1", dict(n=512, dsp=24, num_ant=4, snr=20, prefix=64, ppm=282,
                               kind="short", k=1)),
    ("item 5 large, K 2", dict(n=512, dsp=24, num_ant=4, snr=20, prefix=64, ppm=282,
                               kind="short", k=2)),
    ("item 5 small, K 1", dict(n=512, dsp=24, num_ant=2, snr=29, prefix=80, ppm=205,
                               kind="short", k=1)),
    ("item 5 small, K 2", dict(n=512, dsp=24, num_ant=2, snr=29, prefix=80, ppm=205,
                               kind="short", k=2)),
    ("item 5 large, K 16", dict(n=512, dsp=24, num_ant=4, snr=20, prefix=64, ppm=282,
                                kind="short", k=16)),
)


def drift_cases(trials):
    print(f"\ndrift cases, d 1 seeds on draws {CHECK_SET}, release gate")
    print("case                           s dB med  gear on  later in E_EDGE: release  "
          "gear  floored gear  first in E_MOVE: release  gear  floored")
    for index, (name, case) in enumerate(DRIFT_CASES):
        rng = np.random.default_rng([CHECK_SET, 2, index])
        out = st.cell_seeds(rng, case["n"], case["dsp"], case["num_ant"], case["snr"], 1,
                            (case["ppm"] - 1e-3, case["ppm"]), case["kind"], trials,
                            prefix_fixed=case["prefix"])
        out["ant"] = np.full(out["s"].size, case["num_ant"])
        pick = sc.taken(out, sc.RELEASE)
        on = out["s"] >= FLOORS[sc.CLASS_OF[case["num_ant"]]]
        later = {"release": 0, "gear": 0, "floored": 0}
        first = {"release": 0, "gear": 0, "floored": 0}
        for t in range(out["s"].size):
            start = out["edge"][t] + out["dev"][t] if pick[t] else 0.0
            for label, gear in (("release", sc.GEAR_RELEASE), ("gear", sc.GEAR_FIRST),
                                ("floored", sc.GEAR_FIRST if on[t] else sc.GEAR_RELEASE)):
                errors = sc.loop_errors(out["edge"][t], start, case["k"], gear)
                later[label] += max(abs(e) for f in errors[1:] for e in f) < sc.E_EDGE
                first[label] += max(abs(e) for e in errors[0]) < sc.E_MOVE
        size = out["s"].size
        noise = np.sqrt(np.mean(out["dev"] ** 2) / 2)
        noisy = sc.later_share(out, pick, case, sc.GEAR_FIRST, noise, [CHECK_SET, 4, index])
        noisy_release = sc.later_share(out, pick, case, sc.GEAR_RELEASE, noise,
                                       [CHECK_SET, 4, index])
        print(f"{name:30s} {s_db(np.median(out['s'])):8.1f}  {on.mean():7.3f}  "
              f"{later['release'] / size:22.3f}  {later['gear'] / size:4.3f}  "
              f"{later['floored'] / size:12.3f}  {first['release'] / size:23.3f}  "
              f"{first['gear'] / size:4.3f}  {first['floored'] / size:7.3f}  "
              f"noise {noise:.3f}: release {noisy_release:.3f} gear {noisy:.3f}")


# -----------------------------------------------------------------------------
# Floor on held-out draws
# -----------------------------------------------------------------------------
def floor_check():
    print(f"\nS_GEAR on held-out draws {CHECK_SET}: cells whose median s lies at or above the "
          f"floor of their class and whose gear rate noise exceeds E_FLOOR (K 5)")
    for cls in sc.CLASSES:
        snrs = range(int(s_db(FLOORS[cls])) - 1, int(s_db(FLOORS[cls])) + 4)
        worst = []
        for cell_id, (n, dsp, snr) in enumerate(itertools.product(
                (256, 512, 1024, 4096), (6, 24), snrs)):
            rng = np.random.default_rng([CHECK_SET, 3, cls, cell_id])
            noise, s = cell_noise(rng, n, dsp, cls, snr)
            rate = sc.gear_noise(rng, noise, sc.GEAR_FIRST)
            if s >= FLOORS[cls]:
                worst.append((rate, n, dsp, snr, s_db(s)))
        worst.sort(reverse=True)
        over = [w for w in worst if w[0] > st.E_FLOOR]
        print(f"class {cls}: {len(over)} of {len(worst)} cells above the floor beyond E_FLOOR; "
              "worst " + ", ".join(f"N {w[1]} D {w[2]} {w[3]} dB (s {w[4]:.1f} dB) {w[0]:.4f}"
                                   for w in worst[:3]))


# -----------------------------------------------------------------------------
# Low SNR without the floor
# -----------------------------------------------------------------------------
def low_snr():
    print("\nzero drift, band-edge prediction error of frames 2 to 4 (rms rad, share of "
          "symbols beyond pi/8), release / gear without the floor")
    rng = np.random.default_rng([CHECK_SET, 5])
    for n, dsp, ant, snr in ((512, 24, 1, 5), (4096, 12, 1, 5), (512, 24, 2, 5)):
        noise, s = cell_noise(rng, n, dsp, ant, snr)
        row = []
        for k in (1, 5, 16):
            for gear in (sc.GEAR_RELEASE, sc.GEAR_FIRST):
                errors = []
                for _ in range(400):
                    frames = sc.loop_errors(0.0, 0.0, k, gear, noise, rng)
                    errors += [e for f in frames[1:] for e in f]
                errors = np.abs(errors)
                row.append(f"{np.sqrt(np.mean(errors ** 2)):.3f} {np.mean(errors > np.pi / 8):.3f}")
        print(f"N {n} D {dsp} {ant} ant {snr} dB (noise {noise:.3f}): K 1 " + " / ".join(row[0:2])
              + ", K 5 " + " / ".join(row[2:4]) + ", K 16 " + " / ".join(row[4:6]))


# -----------------------------------------------------------------------------
# Floor on the predicted seed noise instead of s
# -----------------------------------------------------------------------------
BASE_SETS = (7396, 7397)


def base_cells(base_set):
    cells = []
    for cell_id, (n, dsp, ant, snr) in enumerate(itertools.product(
            (256, 512, 1024, 4096), (6, 24), (1, 2, 4), range(5, 41))):
        rng = np.random.default_rng([base_set, cell_id])
        out = st.cell_seeds(rng, n, dsp, ant, snr, 1, (0, 0), "exponential", 100,
                            prefix_fixed=n // 8)
        noise = np.sqrt(np.mean(out["err"] ** 2) / 2)
        cells.append((float(np.median(out["prec"])), sc.gear_noise(rng, noise, sc.GEAR_FIRST),
                      n, dsp, ant, snr))
    return cells


def base_floor():
    chosen = base_cells(BASE_SETS[0])
    fails = [c[0] for c in chosen if c[1] > st.E_FLOOR]
    floor = int(math.ceil(max(fails) + DB))
    print(f"\nfloor on base = L2(n) + L2(a) + s, chosen on draws {BASE_SETS[0]}: B_GEAR {floor}")
    check = base_cells(BASE_SETS[1])
    over = [c for c in check if c[0] >= floor and c[1] > st.E_FLOOR]
    print(f"check draws {BASE_SETS[1]}: {len(over)} of "
          f"{sum(c[0] >= floor for c in check)} cells above B_GEAR beyond E_FLOOR "
          + ", ".join(f"N {c[2]} D {c[3]} {c[4]} ant {c[5]} dB {c[1]:.4f}" for c in over[:4]))
    for index, (name, case) in enumerate(sc.TARGETS[:2]):
        out = sc.target_seeds(case, 1, [sc.TARGET_SET, index, 1])
        out["ant"] = np.full(out["s"].size, case["num_ant"])
        pick = sc.taken(out, sc.RELEASE)
        on = out["prec"] >= floor
        ok = 0
        for t in range(out["s"].size):
            start = out["edge"][t] + out["dev"][t] if pick[t] else 0.0
            errors = sc.loop_errors(out["edge"][t], start, case["k"],
                                    sc.GEAR_FIRST if on[t] else sc.GEAR_RELEASE)
            ok += max(abs(e) for f in errors[1:] for e in f) < sc.E_EDGE
        print(f"{name}: gear on in {on.mean():.3f}, later frames within E_EDGE in "
              f"{ok / out['s'].size:.3f}")


# -----------------------------------------------------------------------------
# Gear held for a count of usable symbols across frames
# -----------------------------------------------------------------------------
def span_errors(edge_rate, start, k, span, frames=8):
    truth = post = 0.0
    rate = start
    errors = []
    updates = 0
    for _ in range(frames):
        post = truth
        errors.append([])
        for _ in range(k):
            slope_gain, rate_gain = sc.GEAR_FIRST if updates < span else sc.GEAR_RELEASE
            truth += edge_rate
            pred = post + rate
            errors[-1].append(truth - pred)
            post = pred + slope_gain * (truth - pred)
            rate += rate_gain * (truth - pred)
            updates += 1
        truth += edge_rate
    return errors


def span_check():
    print("\nitem 5 cases at K 1 and 2, frames after the first within E_EDGE: "
          "gear for one frame / gear for the first 5 usable symbols")
    for index, (name, case) in enumerate(sc.TARGETS[:2]):
        out = sc.target_seeds(case, 1, [CHECK_SET, 6, index])
        out["ant"] = np.full(out["s"].size, case["num_ant"])
        pick = sc.taken(out, sc.RELEASE)
        for k in (1, 2, 5):
            one = five = 0
            for t in range(out["s"].size):
                start = out["edge"][t] + out["dev"][t] if pick[t] else 0.0
                late = [max(abs(e) for f in span_errors(out["edge"][t], start, k, span)[1:]
                            for e in f) < sc.E_EDGE for span in (k, 5)]
                one += late[0]
                five += late[1]
            print(f"{name}, K {k}: {one / out['s'].size:.3f} / {five / out['s'].size:.3f}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trials", type=int, default=200)
    parser.add_argument("--part", choices=("k", "drift", "floor", "low", "base", "span", "all"), default="all")
    args = parser.parse_args()
    if args.part in ("k", "all"):
        by_frame_length()
    if args.part in ("drift", "all"):
        drift_cases(args.trials)
    if args.part in ("low", "all"):
        low_snr()
    if args.part in ("base", "all"):
        base_floor()
    if args.part in ("span", "all"):
        span_check()
    if args.part in ("floor", "all"):
        floor_check()


if __name__ == "__main__":
    main()
