# =============================================================================
# dc_ratio_review.py : failing cases of the DC run test
# =============================================================================
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import dc_ratio_study as st  # noqa: E402
import acq_model as am  # noqa: E402

RULE = ("run", (9, 256))
SEED = 83000


def overlaps(run, runs):
    return any(r[0] < run[1] and run[0] < r[1] for r in runs)


# -----------------------------------------------------------------------------
# Top-level draw, N 256: runs with and without the pulses
# -----------------------------------------------------------------------------
def top_draw():
    print("Top-level draw N 256 (seed 265), runs per threshold")
    search, alone, _ = st.top_target(256)
    for ta in (0x22A6, 0x2400, 0x2666, 0x3333):
        for name, s in (("pulses", search), ("noise ", alone)):
            for run in s.runs(ta):
                print(f"  0x{ta:04X} {name} run {run[0]}..{run[1]} len {run[1] - run[0]} "
                      f"metric {s.metric[run[0]:run[1]].max():.3f} ratio {s.run_value(run):.3f} "
                      f"share {bool(s.share[run[0]:run[1]].any())} run test {s.rejects(run, RULE)}")


# -----------------------------------------------------------------------------
# Weak pulses on fresh draws
# -----------------------------------------------------------------------------
def weak_pulses(draws=10):
    print(f"Weak pulses, seed {SEED}, {draws} draws of 13 pulses per row, runs caused by DC "
          "(C0) kept by share / run test")
    rng = np.random.default_rng(SEED)
    for n, antennas, rms, amplitude in ((256, 1, 600.0, 0.02), (256, 2, 600.0, 0.02),
                                        (256, 1, 600.0, 0.03), (256, 1, 300.0, 0.01),
                                        (512, 1, 600.0, 0.02), (256, 1, 450.0, 0.015)):
        tally = {ta: [0, 0, 0, []] for ta in (0x22A6, 0x2400, 0x2666, 0x3333)}
        for _ in range(draws):
            runs, alone = st.dc_runs(rng, n, antennas, rms, amplitude, "pulse", tuple(tally))
            for ta, found in runs.items():
                tally[ta][0] += len(found)
                tally[ta][1] += sum(not s.rejects(r, "share") for s, r in found)
                kept = [s.run_value(r) for s, r in found if not s.rejects(r, RULE)]
                tally[ta][2] += len(kept)
                tally[ta][3] += kept
        for ta, (total, old, new, values) in tally.items():
            text = ", ".join(f"{v:.3f}" for v in sorted(values)[:4])
            print(f"  N {n} {antennas} ant {rms:.0f} rms {100 * amplitude:.1f} % 0x{ta:04X}: "
                  f"{total} DC runs, kept {old} / {new} {text}")


# -----------------------------------------------------------------------------
# Runs that C0 calls noise although the noise alone reports nothing there
# -----------------------------------------------------------------------------
def c0_hidden(draws=10):
    print(f"Runs kept by the run test that overlap no reportable run of the noise alone, "
          f"seed {SEED + 1}, N 256, 5 % pulses, 300 rms, {draws} draws per row")
    rng = np.random.default_rng(SEED + 1)
    for antennas in (1, 2, 4):
        for ta in (0x22A6, 0x2400):
            hidden = []
            for _ in range(draws):
                x, base = st.dc_stream(rng, 256, antennas, 300.0, 0.05, "pulse")
                with_dc = st.Search(*st.remove(x, 256), 256)
                alone = st.Search(*st.remove(base, 256), 256)
                noise_runs = alone.runs(ta)
                for run in with_dc.runs(ta):
                    if with_dc.rejects(run, RULE) or overlaps(run, noise_runs):
                        continue
                    above, _, _ = am.metric(alone.sums["pr"], alone.sums["pi"],
                                            alone.sums["r"], ta)
                    hidden.append((int(run[0]), int(run[1] - run[0]),
                                   int(above[run[0]:run[1]].sum()),
                                   round(with_dc.run_value(run), 3)))
            text = ", ".join(f"start {a} length {b} noise above {c} ratio {d}"
                             for a, b, c, d in hidden)
            print(f"  {antennas} ant 0x{ta:04X}: {len(hidden)} runs {text}")


# -----------------------------------------------------------------------------
# Noise alone: reportable runs per stream and how the run test treats them
# -----------------------------------------------------------------------------
def noise_runs(draws=20):
    print(f"Noise alone, seed {SEED + 2}, {draws} draws of 45N groups, 300 rms")
    rng = np.random.default_rng(SEED + 2)
    for n, antennas in ((256, 1), (256, 2), (256, 4), (512, 2)):
        for ta in (0x22A6, 0x2400, 0x2666, 0x3333):
            count = rejected = 0
            for _ in range(draws):
                base = st.noise(rng, antennas, 45 * n, 300.0)
                alone = st.Search(*st.remove(base, n), n)
                runs = alone.runs(ta)
                count += len(runs)
                rejected += sum(alone.rejects(r, RULE) for r in runs)
            print(f"  N {n} {antennas} ant 0x{ta:04X}: {count} runs, run test rejects {rejected}")


# -----------------------------------------------------------------------------
# Pulses of other widths
# -----------------------------------------------------------------------------
def width_stream(rng, n, antennas, rms, amplitude, width):
    lead, count, spacing = 3 * n, 10, 4 * n
    base = st.noise(rng, antennas, lead + count * spacing + 3 * n, rms)
    offset = amplitude * st.FULL_SCALE * np.exp(2j * np.pi * rng.random())
    x = base.copy()
    for j in range(count):
        begin = lead + spacing * j
        x[0, begin:begin + width] += offset
    return x, base


def other_widths(draws=6):
    print(f"Pulses of other widths, seed {SEED + 3}, {draws} draws of 10 pulses per row, "
          "runs caused by DC (C0) kept by share / run test")
    rng = np.random.default_rng(SEED + 3)
    thresholds = (0x22A6, 0x2400, 0x2666, 0x4000)
    for n in (256, 1024):
        for antennas in (1, 2):
            for rms, amplitude in ((300.0, 0.05), (600.0, 0.02), (150.0, 0.3)):
                for fraction in (0.125, 0.25, 0.75, 1.0, 1.5):
                    width = int(fraction * n)
                    tally = {ta: [0, 0, 0, []] for ta in thresholds}
                    for _ in range(draws):
                        x, base = width_stream(rng, n, antennas, rms, amplitude, width)
                        with_dc = st.Search(*st.remove(x, n), n)
                        alone = st.Search(*st.remove(base, n), n)
                        runs = st.caused_by_dc(with_dc, alone, thresholds)
                        for ta, found in runs.items():
                            tally[ta][0] += len(found)
                            tally[ta][1] += sum(not s.rejects(r, "share") for s, r in found)
                            kept = [s.run_value(r) for s, r in found if not s.rejects(r, RULE)]
                            tally[ta][2] += len(kept)
                            tally[ta][3] += kept
                    text = " ".join(f"0x{ta:04X} {t}:{o}/{k}" for ta, (t, o, k, _) in tally.items())
                    low = min((v for *_, vals in tally.values() for v in vals), default=None)
                    print(f"  N {n} {antennas} ant {rms:.0f} rms {100 * amplitude:.0f} % width "
                          f"{fraction:g}N: {text}" + (f" lowest kept {low:.3f}" if low else ""))



# -----------------------------------------------------------------------------
# DC runs that the share keeps and the run test rejects
# -----------------------------------------------------------------------------
def share_misses():
    print(f"DC changes of the study's cases, seed {SEED + 4}, runs caused by DC (C0) that the "
          "share keeps, with the run test's answer")
    rng = np.random.default_rng(SEED + 4)
    thresholds = (0x22A6, 0x2400, 0x2666, 0x3333)
    for case in st.DC_CASES:
        runs, alone = st.dc_runs(rng, *case[1:], case[0], thresholds)
        for ta, found in runs.items():
            for search, run in found:
                if not search.rejects(run, "share"):
                    print(f"  {case[0]} N {case[1]} {case[2]} ant {case[3]:.0f} rms "
                          f"{100 * case[4]:.0f} % 0x{ta:04X}: run {run[0]}..{run[1]} ratio "
                          f"{search.run_value(run):.3f} run test rejects "
                          f"{search.rejects(run, RULE)}, noise-alone runs "
                          f"{len(alone.runs(ta))}")


STEPS = {"top": top_draw, "weak": weak_pulses, "c0": c0_hidden, "noise": noise_runs,
         "widths": other_widths, "share": share_misses}

if __name__ == "__main__":
    for name in sys.argv[1:] or list(STEPS):
        STEPS[name]()
