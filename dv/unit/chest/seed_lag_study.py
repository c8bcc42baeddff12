#!/usr/bin/env python3
# =============================================================================
# seed_lag_study.py : slope seeds of the offset cases at the seed lag
# =============================================================================

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

import seed_class_study as sc  # noqa: E402
import seed_gate_study as st  # noqa: E402
from vzmodel import chest as ch  # noqa: E402

# the loop model of the class study comes with the release setup
st.design_setup()

# -----------------------------------------------------------------------------
# Criteria, fixed before the study
# -----------------------------------------------------------------------------
# A2  at d 1 at least TAKE_MIN of the seeds of each case taken, none bad
# A3  release loop gains, measurement noise of the trackers' own lag: in at
#     least LOOP_MIN of the draws of each case every band-edge prediction
#     error after the first demodulated frame stays below E_EDGE
TAKE_MIN = 0.95
LOOP_MIN = 0.99
BEYOND = 0.25

# held-out realizations: generator seeds no test uses. The lag was chosen on
# CHOICE_SET, A2 and A3 are measured on TARGET_SET, which chose nothing.
CHOICE_SET = 7410
TARGET_SET = 7411
CAP_SET = 7412
TRIALS = 400

CASES = (
    ("large build, 4 antennas at 20 dB", dict(n=512, dsp=24, num_ant=4, snr=20, prefix=64,
                                              ppm=282, kind="short", k=5)),
    ("small build, 2 antennas at 29 dB", dict(n=512, dsp=24, num_ant=2, snr=29, prefix=80,
                                              ppm=205, kind="short", k=4)),
    ("small build, D 6, 2 antennas at 20 dB", dict(n=512, dsp=6, num_ant=2, snr=20, prefix=80,
                                                   ppm=206, kind="short16", k=2)),
    ("drift_schedule_moves, noiseless 400 ppm", dict(n=256, dsp=12, num_ant=2, snr=None,
                                                     prefix=64, ppm=400, kind="exp16", k=16)),
)

# Cells whose seed lag the lag buffer holds below 3N/8 at d 1:
# (build, N, D, antennas, SNR, prefix, band)
CAPPED = (
    ("large", 4096, 6, 1, 10, 128, (20, 118)),
    ("large", 4096, 6, 4, 10, 128, (20, 118)),
    ("large", 4096, 12, 1, 10, 128, (20, 118)),
    ("large", 2048, 6, 1, 10, 256, (50, 230)),
    ("small", 2048, 6, 2, 10, 256, (50, 230)),
    ("small", 2048, 12, 2, 10, 256, (50, 230)),
    ("small", 1024, 6, 2, 10, 128, (50, 300)),
)


def seeds(case, dist, base, force=None, rule=True):
    st.LAG_RULE, st.LAG_FORCE = rule, force
    rng = np.random.default_rng(base)
    ppm = case["ppm"]
    out = st.cell_seeds(rng, case["n"], case["dsp"], case["num_ant"], case["snr"], dist,
                        (ppm - 1e-3, ppm), case["kind"], TRIALS, prefix_fixed=case["prefix"])
    st.LAG_RULE, st.LAG_FORCE = True, None
    return out


def taken(out):
    return st.taken(out, ch.S_FLOOR, ch.Q_SIG, ch.Q_ABS)


def relative(out):
    return out["dev"] / np.maximum(out["edge"], 1e-12)


def choose():
    """Seed error by lag factor at d 1, on the draws that chose the lag."""
    print(f"lag choice, draws {CHOICE_SET}, d 1, relative seed error rms and share beyond "
          f"{BEYOND:.0%}")
    print("case                                       lag      rms     beyond")
    for index, (name, case) in enumerate(CASES[:3]):
        for force in (0, 1, 2, 3):
            rel = relative(seeds(case, 1, [CHOICE_SET, index], force))
            print(f"{name:42s} {1 << force}λ {np.sqrt(np.mean(rel ** 2)):9.3f}"
                  f"  {np.mean(abs(rel) > BEYOND):9.3f}")


def capped():
    """Share of the seeds taken where the buffer holds the lag below 3N/8."""
    print(f"\ncells with the seed lag held by the lag buffer, d 1, short channel, draws {CAP_SET}")
    print("build  N     D   antennas  SNR  lag      taken  beyond 25 %")
    for index, (build, n, dsp, ant, snr, prefix, band) in enumerate(CAPPED):
        st.LOG2_NMAX = 12 if build == "large" else 11
        case = dict(n=n, dsp=dsp, num_ant=ant, snr=snr, prefix=prefix, kind="short")
        rng = np.random.default_rng([CAP_SET, index])
        out = st.cell_seeds(rng, n, dsp, ant, snr, 1, band, "short", 300, prefix_fixed=prefix)
        rel = relative(out)
        extra = st.lag_extra(n, dsp, 1)
        print(f"{build:5s}  {n:4d}  {dsp:2d}  {ant:8d}  {snr:3d}  {1 << extra}λ {taken(out).mean():9.3f}"
              f"  {np.mean(abs(rel) > BEYOND):11.3f}")
        del case
    st.LOG2_NMAX = 12


def targets():
    verdict = True
    for index, (name, case) in enumerate(CASES):
        scored = index < 3
        snr = "noiseless" if case["snr"] is None else f"{case['snr']} dB"
        print(f"{name}: N {case['n']}, D {case['dsp']}, L {case['prefix']}, {case['num_ant']} "
              f"antennas, {snr}, {case['ppm']} ppm, {case['kind']} channel, K {case['k']}")
        print("lag  d  taken  bad taken  relative error rms  beyond 25 %")
        found = {}
        for rule, label in ((False, "λ"), (True, "λs")):
            for dist in st.DISTANCES:
                out = seeds(case, dist, [TARGET_SET, index, dist], rule=rule)
                found[rule, dist] = out
                pick = taken(out)
                rel = relative(out)
                print(f"{label:3s}  {dist}  {pick.mean():5.3f}  {(pick & out['bad']).sum():9d}"
                      f"  {np.sqrt(np.mean(rel ** 2)):18.3f}  {np.mean(abs(rel) > BEYOND):11.3f}")
        # the trackers measure each data symbol at their own lag, whose error
        # over one symbol is that of a release-lag seed at d 1
        noise = np.sqrt(np.mean(found[False, 1]["dev"] ** 2) / 2)
        out = found[True, 1]
        pick = taken(out)
        clean = sc.later_share(out, pick, case, sc.GEAR_RELEASE)
        noisy = sc.later_share(out, pick, case, sc.GEAR_RELEASE, noise, [TARGET_SET, index, 99])
        print(f"seed lag at d 1, later frames within E_EDGE: {noisy:.3f} with measurement noise "
              f"{noise:.3f} rad, {clean:.3f} without")
        if scored:
            met = pick.mean() >= TAKE_MIN and not (pick & out["bad"]).any()
            print(f"A2 {'met' if met else 'MISSED'}")
            verdict &= met
            met = noisy >= LOOP_MIN
            print(f"A3 {'met' if met else 'MISSED'}")
            verdict &= met
        print()
    return verdict


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--small", action="store_true",
                        help="seed lags of the small build's lag buffer")
    parser.add_argument("--choose", action="store_true",
                        help="the lag comparison on its own draws only")
    args = parser.parse_args()
    if args.choose:
        choose()
        return
    if args.small:
        st.LOG2_NMAX = 11

    print("criteria fixed before the study:")
    print(f"  A2 at d 1 at least {TAKE_MIN} of the seeds of each item-4 case taken, none bad")
    print(f"  A3 release loop gains with the trackers' measurement noise: every band-edge error "
          f"after the first demodulated frame below E_EDGE {sc.E_EDGE:.3f} rad in at least "
          f"{LOOP_MIN} of the draws")
    print("  the drift_schedule_moves case and the capped cells are measured without a criterion")
    print(f"gate constants of the model: S_FLOOR {ch.S_FLOOR}, Q_SIG {ch.Q_SIG}, Q_ABS {ch.Q_ABS}; "
          f"draws {TARGET_SET}, {TRIALS} per case and d, lag buffer 2^{st.LOG2_NMAX - 5}\n")
    verdict = targets()
    capped()
    print(f"\nall criteria {'met' if verdict else 'NOT met'}")


if __name__ == "__main__":
    main()
