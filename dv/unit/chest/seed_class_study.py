#!/usr/bin/env python3
# =============================================================================
# seed_class_study.py : slope-seed gate constants by antenna count
# =============================================================================

import argparse
import itertools
import math
import multiprocessing
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

import seed_gate_study as st  # noqa: E402
from vzmodel import chest as ch  # noqa: E402

# measured against the release gate, at the trackers' lag
st.release_setup()
S_FLOOR, Q_SIG, Q_ABS = st.RELEASE_CONSTANTS

# -----------------------------------------------------------------------------
# Criteria, fixed before the study
# -----------------------------------------------------------------------------
# P1  check set: no cell of the two- and four-antenna classes beyond P_BAD, and
#     no more one-antenna cells beyond P_BAD than the release constants give
# P2  item 5 targets at d 1: at least TAKE_MIN of the seeds taken, none bad
# P3  item 5 targets, class constants and first-frame gear: in at least
#     LOOP_MIN of the draws the band-edge prediction error of every data symbol
#     after the first demodulated frame stays below E_EDGE, half the noiseless
#     phase margin of a 16-QAM corner point
TAKE_MIN = 0.95
LOOP_MIN = 0.99
E_EDGE = 0.5 * (math.pi / 4 - math.atan(2.0 / 3.0))

# Item 6 has a noiseless EVM of -26.2 dB. A band-edge error e adds e^2/3 to
# the mean square error of a symbol, which stays within 3 dB below E_MOVE.
E_MOVE = math.sqrt(3 * 10 ** (-26.2 / 10))

# fractions of the measured error taken by the slope and the rate
GEAR_RELEASE = (1 / 4, 1 / 16)
GEAR_FIRST = (1 / 2, 1 / 4)

# class of each enabled antenna count; three antennas take the two-antenna
# constants, because they are not drawn in the calibration set
CLASS_OF = {1: 1, 2: 2, 3: 2, 4: 4}
CLASSES = (1, 2, 4)

# held-out realizations: generator seeds no test uses
CAL_SET = 7371
CHECK_SET = 7372
TARGET_SET = 7373

# With the calibration at P_BAD the check set had cells beyond P_BAD, so a
# second calibration at half of P_BAD is run on a new pair of sets.
MARGIN_SETS = (7381, 7382)
GEAR_SET = 7391

CAL_ANTENNAS = (1, 2, 4)
CHECK_ANTENNAS = (1, 2, 3, 4)
SPREAD = 20.0       # dB, largest excess noise of one antenna in half of the seeds
TARGET_TRIALS = 400

RELEASE = {a: (Q_SIG, Q_ABS) for a in (1, 2, 3, 4)}

# Fault-report cases. The two item 5 cases use 1 to 4 paths within 8 samples,
# the item 6 case the channel of the drift test (exponential, 16 samples).
TARGETS = (
    ("item 5, large build", dict(n=512, dsp=24, num_ant=4, snr=20, prefix=64, ppm=282,
                                 kind="short", k=5)),
    ("item 5, small build", dict(n=512, dsp=24, num_ant=2, snr=29, prefix=80, ppm=205,
                                 kind="short", k=4)),
    ("item 6, small build", dict(n=256, dsp=12, num_ant=2, snr=None, prefix=64, ppm=400,
                                 kind="exp16", k=16)),
)


# -----------------------------------------------------------------------------
# Sets
# -----------------------------------------------------------------------------
def cells_of(antennas):
    cells = []
    for cell in itertools.product(st.SIZES, st.SPACINGS, antennas, st.SNRS, st.DISTANCES,
                                  st.BANDS, st.CHANNELS):
        if st.prefixes(cell[0], cell[5]):
            cells.append(cell)
    return cells


def run_cell(job):
    base, cell_id, cell, trials = job
    rng = np.random.default_rng([base, cell_id])
    return cell, st.cell_seeds(rng, *cell, trials, spread=SPREAD)


def run_set(base, antennas, trials, jobs):
    work = [(base, i, cell, trials) for i, cell in enumerate(cells_of(antennas))]
    with multiprocessing.Pool(jobs) as pool:
        return dict(pool.map(run_cell, work, chunksize=4))


def flatten(cells):
    keys, flat, sizes = st.flatten(cells)
    flat["ant"] = np.array([keys[c][2] for c in flat["cell"]])
    return keys, flat, sizes


def subset(cells, antennas):
    return {c: v for c, v in cells.items() if c[2] in antennas}


# -----------------------------------------------------------------------------
# Gate with constants by class
# -----------------------------------------------------------------------------
def taken(flat, table):
    q_sig = np.array([table[a][0] for a in flat["ant"]])
    q_abs = np.array([table[a][1] for a in flat["ant"]])
    return (flat["valid"] & flat["in_bound"] & (flat["s"] >= S_FLOOR)
            & ((flat["sig"] >= q_sig) | (flat["prec"] >= q_abs)))


def calibrate(cal, share):
    """Constants of each class that keep at most share of a cell's seeds taken and bad."""
    table = {}
    criterion = st.P_BAD
    st.P_BAD = share
    for cls in CLASSES:
        members = [a for a, c in CLASS_OF.items() if c == cls and a in CAL_ANTENNAS]
        keys, flat, sizes = flatten(subset(cal, members))
        count, _, q_sig, q_abs = st.calibrate(flat, sizes, floors=[S_FLOOR])
        good = int((~flat["bad"]).sum())
        k_sig = math.sqrt(2.0 ** (q_sig / 1024) * (2 * math.pi / 2 ** 24) ** 2 / 4)
        edge = 13 / 3 * math.sqrt(4 / 2.0 ** (q_abs / 1024))
        print(f"class {cls}: Q_SIG {q_sig} (|alpha| >= {k_sig:.2f} sigma), Q_ABS {q_abs} "
              f"(predicted band-edge error {edge:.4f} rad per symbol), "
              f"{count} of {good} good seeds taken")
        for a, c in CLASS_OF.items():
            if c == cls:
                table[a] = (q_sig, q_abs)
    st.P_BAD = criterion
    return table


def over_cells(keys, flat, sizes, pick):
    bad = np.bincount(flat["cell"][pick & flat["bad"]], minlength=len(keys))
    return [(keys[i], bad[i], sizes[i]) for i in range(len(keys))
            if bad[i] > st.P_BAD * sizes[i] + 1e-9]


def report_check(check, table):
    keys, flat, sizes = flatten(check)
    verdict = True
    for name, gate in (("release constants", RELEASE), ("class constants", table)):
        pick = taken(flat, gate)
        print(f"\n{name}: {pick.sum()} of {sizes.sum()} seeds taken, "
              f"{(pick & flat['bad']).sum()} taken and bad")
        print("antennas  good taken         taken and bad  cells beyond P_BAD")
        for a in CHECK_ANTENNAS:
            mine = flat["ant"] == a
            good = mine & ~flat["bad"]
            over = [o for o in over_cells(keys, flat, sizes, pick) if o[0][2] == a]
            print(f"{a:8d}  {(pick & good).sum():6d} of {good.sum():6d}  "
                  f"{(pick & mine & flat['bad']).sum():13d}  {len(over)}")
            for cell, count, size in over:
                print(f"          {st.cell_name(cell)}: {count} of {size}")
    release_over = {o[0] for o in over_cells(keys, flat, sizes, taken(flat, RELEASE))}
    class_over = over_cells(keys, flat, sizes, taken(flat, table))
    multi = [o for o in class_over if CLASS_OF[o[0][2]] != 1]
    single = [o for o in class_over if CLASS_OF[o[0][2]] == 1]
    single_release = [c for c in release_over if c[2] == 1]
    verdict = not multi and len(single) <= len(single_release)
    print(f"\nP1 {'met' if verdict else 'MISSED'}: {len(multi)} cells of the two- and "
          f"four-antenna classes beyond P_BAD, {len(single)} one-antenna cells against "
          f"{len(single_release)} with the release constants")

    print("\nshare of good seeds taken with the class constants, by SNR and antennas "
          "(drifting bands pooled, release constants in parentheses)")
    print("SNR       " + "".join(f"{a:>17d}" for a in CHECK_ANTENNAS))
    for snr in st.SNRS:
        row = []
        for a in CHECK_ANTENNAS:
            ids = np.array([i for i, c in enumerate(keys)
                            if c[2] == a and c[3] == snr and c[5] != (0, 0)])
            sel = np.isin(flat["cell"], ids) & ~flat["bad"]
            new = taken(flat, table)[sel].mean() if sel.any() else 0.0
            old = taken(flat, RELEASE)[sel].mean() if sel.any() else 0.0
            row.append(f"   {new:6.3f} ({old:5.3f})")
        print(f"{st.snr_name(snr):10s}" + "".join(row))
    return verdict


# -----------------------------------------------------------------------------
# Target cases
# -----------------------------------------------------------------------------
def loop_errors(edge_rate, start, k, gear, noise=0.0, rng=None, frames=4):
    """Band-edge prediction errors of the slope loop, one list per frame, in rad.

    edge_rate is the true band-edge turn per symbol and start the rate at the
    lock preamble. Every preamble sets the slope exactly and keeps the rate.
    A data symbol of the first frame updates by the gear's fractions of its
    measured error, a later one by a quarter and a sixteenth. noise is the
    rms of the measurement in band-edge rad.
    """
    truth = post = 0.0
    rate = start
    errors = []
    for frame in range(frames):
        post = truth
        errors.append([])
        slope_gain, rate_gain = gear if frame == 0 else GEAR_RELEASE
        for _ in range(k):
            truth += edge_rate
            pred = post + rate
            errors[-1].append(truth - pred)
            measured = truth - pred + (noise * rng.standard_normal() if noise else 0.0)
            post = pred + slope_gain * measured
            rate += rate_gain * measured
        truth += edge_rate
    return errors


def target_seeds(case, dist, base):
    rng = np.random.default_rng(base)
    ppm = case["ppm"]
    return st.cell_seeds(rng, case["n"], case["dsp"], case["num_ant"], case["snr"], dist,
                         (ppm - 1e-3, ppm), case["kind"], TARGET_TRIALS,
                         prefix_fixed=case["prefix"])


def later_share(out, pick, case, gear, noise=0.0, base=None):
    """Share of draws whose frames after the first stay within E_EDGE."""
    rng = np.random.default_rng(base)
    ok = 0
    for t in range(out["s"].size):
        start = out["edge"][t] + out["dev"][t] if pick[t] else 0.0
        errors = loop_errors(out["edge"][t], start, case["k"], gear, noise, rng)
        ok += max(abs(e) for frame in errors[1:] for e in frame) < E_EDGE
    return ok / out["s"].size


def first_share(out, pick, case, gear):
    """Share of draws whose first frame stays within E_MOVE at every symbol."""
    ok = 0
    for t in range(out["s"].size):
        start = out["edge"][t] + out["dev"][t] if pick[t] else 0.0
        errors = loop_errors(out["edge"][t], start, case["k"], gear)
        ok += max(abs(e) for e in errors[0]) < E_MOVE
    return ok / out["s"].size


def report_targets(table):
    verdict = True
    for index, (name, case) in enumerate(TARGETS):
        a = case["num_ant"]
        snr = "noiseless" if case["snr"] is None else f"{case['snr']} dB"
        print(f"\n{name}: N {case['n']}, D {case['dsp']}, L {case['prefix']}, {a} antennas, "
              f"{snr}, {case['ppm']} ppm, {case['kind']} channel, K {case['k']}, "
              f"{TARGET_TRIALS} draws per d")
        print("d  taken release  taken class  bad taken  relative error rms  "
              "above +10 %  above +13 %")
        seeds = {}
        for dist in st.DISTANCES:
            out = target_seeds(case, dist, [TARGET_SET, index, dist])
            out["ant"] = np.full(out["s"].size, a)
            seeds[dist] = out
            old = taken(out, RELEASE)
            new = taken(out, table)
            rel = out["dev"] / np.maximum(out["edge"], 1e-12)
            print(f"{dist}  {old.mean():13.3f}  {new.mean():11.3f}  {(new & out['bad']).sum():9d}"
                  f"  {np.sqrt(np.mean(rel ** 2)):18.3f}  {np.mean(rel > 0.10):11.3f}"
                  f"  {np.mean(rel > 0.13):11.3f}")
        out = seeds[1]
        old = taken(out, RELEASE)
        new = taken(out, table)
        if index < 2:
            met = new.mean() >= TAKE_MIN and not (new & out["bad"]).any()
            verdict &= met
            print(f"P2 {'met' if met else 'MISSED'} at d 1")
        noise = np.sqrt(np.mean(out["dev"] ** 2) / 2)
        print("slope loop at d 1          later frames within E_EDGE   same, measurement "
              f"noise {noise:.3f} rad   first frame within E_MOVE")
        for label, pick, gear in (("release", old, GEAR_RELEASE),
                                  ("class constants", new, GEAR_RELEASE),
                                  ("release and gear", old, GEAR_FIRST),
                                  ("class constants and gear", new, GEAR_FIRST)):
            clean = later_share(out, pick, case, gear)
            noisy = later_share(out, pick, case, gear, noise, [TARGET_SET, index, 99])
            first = first_share(out, pick, case, gear)
            print(f"  {label:25s}  {clean:26.3f}  {noisy:38.3f}  {first:24.3f}")
            if index < 2 and label == "class constants and gear":
                met = clean >= LOOP_MIN
                verdict &= met
                print(f"P3 {'met' if met else 'MISSED'}")
    return verdict


def gear_noise(rng, noise, gear, draws=200, symbols=5):
    """Rms rate error after a first frame at zero drift, in band-edge rad per symbol."""
    slope_gain, rate_gain = gear
    rates = []
    for _ in range(draws):
        post = rate = 0.0
        for _ in range(symbols):
            measured = -(post + rate) + noise * rng.standard_normal()
            post = post + rate + slope_gain * measured
            rate += rate_gain * measured
        rates.append(rate)
    return float(np.sqrt(np.mean(np.square(rates))))


def choose_gear_floor():
    """Least preamble S/N per class at which the gear leaves at most E_FLOOR of rate noise.

    Chosen on its own draws (GEAR_SET) at zero drift. The measurement noise of
    a symbol stands in as the d 1 seed error of the cell over the square root
    of 2. Every cell from the floor up must pass.
    """
    print(f"\ngear floor S_GEAR by class, draws {GEAR_SET}: least SNR from which every cell "
          f"(N, D, exponential channel, zero drift) keeps the rate noise of the gear within "
          f"E_FLOOR")
    floors = {}
    for cls in CLASSES:
        fails = []
        for cell_id, (n, dsp, snr) in enumerate(itertools.product(
                (256, 512, 1024, 4096), (6, 24), range(5, 41))):
            rng = np.random.default_rng([GEAR_SET, cls, cell_id])
            out = st.cell_seeds(rng, n, dsp, cls, snr, 1, (0, 0), "exponential", 100,
                                prefix_fixed=n // 8)
            noise = np.sqrt(np.mean(out["err"] ** 2) / 2)
            if gear_noise(rng, noise, GEAR_FIRST) > st.E_FLOOR:
                fails.append((snr, float(np.median(out["s"]))))
        worst = max(fails) if fails else (4, 0.0)
        floors[cls] = int(math.ceil(worst[1] + 1024 * math.log2(10) / 10))
        print(f"class {cls}: last failing SNR {worst[0]} dB (median s {worst[1]:.0f}), "
              f"S_GEAR {floors[cls]} ({floors[cls] * 10 / 1024 / math.log2(10):.1f} dB)")
    return floors


def report_gear_floor(floors):
    """The item 5 targets with the gear only from S_GEAR of their class up."""
    for index, (name, case) in enumerate(TARGETS[:2]):
        out = target_seeds(case, 1, [TARGET_SET, index, 1])
        out["ant"] = np.full(out["s"].size, case["num_ant"])
        pick = taken(out, RELEASE)
        ok = 0
        on = out["s"] >= floors[CLASS_OF[case["num_ant"]]]
        for t in range(out["s"].size):
            start = out["edge"][t] + out["dev"][t] if pick[t] else 0.0
            gear = GEAR_FIRST if on[t] else GEAR_RELEASE
            errors = loop_errors(out["edge"][t], start, case["k"], gear)
            ok += max(abs(e) for frame in errors[1:] for e in frame) < E_EDGE
        print(f"{name}: gear on in {on.mean():.3f} of the draws (median s "
              f"{np.median(out['s']):.0f}), release gate, later frames within E_EDGE in "
              f"{ok / out['s'].size:.3f}")
    return ok


def report_regression():
    """Rate error entering the second frame at zero drift, gear against release gains."""
    print("\nzero drift, rate error entering the second frame (band-edge rad per symbol, rms "
          "over draws), measurement noise from the d 1 seeds of the cell over the square "
          "root of 2")
    print("N     D   antennas  SNR    noise   release  gear")
    rng = np.random.default_rng([TARGET_SET, 100])
    for n, dsp, ant, snr in itertools.product((512, 1024), (6, 24), (1, 2, 4), (5, 10, 20)):
        out = st.cell_seeds(rng, n, dsp, ant, snr, 1, (0, 0), "exponential", 100,
                            prefix_fixed=n // 8)
        noise = np.sqrt(np.mean(out["err"] ** 2) / 2)
        rates = {}
        for label, (slope_gain, rate_gain) in (("release", GEAR_RELEASE), ("gear", GEAR_FIRST)):
            draws = []
            for _ in range(200):
                post = rate = 0.0
                for _ in range(5):
                    measured = -(post + rate) + noise * rng.standard_normal()
                    post = post + rate + slope_gain * measured
                    rate += rate_gain * measured
                draws.append(rate)
            rates[label] = np.sqrt(np.mean(np.square(draws)))
        print(f"{n:4d}  {dsp:2d}  {ant:8d}  {snr:3d}   {noise:5.3f}   {rates['release']:7.4f}"
              f"  {rates['gear']:6.4f}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trials", type=int, default=st.TRIALS)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--gear", action="store_true",
                        help="gear floor S_GEAR only, with the release gate")
    parser.add_argument("--margin", action="store_true",
                        help="calibrate at half of P_BAD, on the second pair of sets")
    args = parser.parse_args()
    if args.gear:
        report_gear_floor(choose_gear_floor())
        return
    sets = MARGIN_SETS if args.margin else (CAL_SET, CHECK_SET)
    share = st.P_BAD / 2 if args.margin else st.P_BAD

    print("criteria fixed before the study:")
    print(f"  seeds bad beyond |true| + {st.E_FLOOR} rad per symbol at the band edge, at most "
          f"{st.P_BAD} of a cell's seeds taken and bad, S_FLOOR held at {S_FLOOR}")
    print(f"  P1 no two- or four-antenna cell of the check set beyond P_BAD, one-antenna "
          f"cells no worse than the release constants")
    print(f"  P2 item 5 targets at d 1: at least {TAKE_MIN} of the seeds taken, none bad")
    print(f"  P3 item 5 targets with the first-frame gear {GEAR_FIRST}: after the first "
          f"demodulated frame a band-edge prediction error below {E_EDGE:.3f} rad in at least "
          f"{LOOP_MIN} of the draws")
    print(f"  item 6 is measured against E_MOVE = {E_MOVE:.3f} rad (3 dB over -26.2 dB) "
          f"without a pass criterion")
    print(f"  calibration at {share} of a cell's seeds taken and bad")
    print(f"draws: calibration set {sets[0]} chooses the constants ({CAL_ANTENNAS} antennas), "
          f"check set {sets[1]} ({CHECK_ANTENNAS} antennas) and target set {TARGET_SET} "
          f"only measure them; {args.trials} seeds per cell, one antenna up to {SPREAD:.0f} dB "
          f"noisier in half of the multi-antenna seeds\n")

    cal = run_set(sets[0], CAL_ANTENNAS, args.trials, args.jobs)
    table = calibrate(cal, share)
    del cal
    check = run_set(sets[1], CHECK_ANTENNAS, args.trials, args.jobs)
    p1 = report_check(check, table)
    del check
    p23 = report_targets(table)
    report_regression()
    print(f"\nall criteria {'met' if p1 and p23 else 'NOT met'}")


if __name__ == "__main__":
    main()
