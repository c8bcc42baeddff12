# =============================================================================
# wts_cases.py : failing cases of the SNR-aware antenna weights
# =============================================================================
"""Noise-only searches at low thresholds, equal antennas at 5 dB and quiet
antennas at N 512 and 2,048, each with the release sums beside the chosen
rule of wts_study.py. Model only."""

import argparse
import os
import sys
from collections import defaultdict
from multiprocessing import Pool

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import weight_sets as ws  # noqa: E402
import wts_study as study  # noqa: E402

RULE, SHARE = study.chosen_design()

# -----------------------------------------------------------------------------
# Noise alone
# -----------------------------------------------------------------------------
NOISE_SEEDS = range(71000, 71004)
NOISE_THRESH = (0x22A6, 0x2400, 0x3333, 0x4000)


def noise_job(args):
    seed, n, ants, thresh = args
    rng = np.random.default_rng([seed, 77])
    total = 33 * n
    r_i = np.clip(np.round(rng.normal(0, 1, (total, ants)) * 300.0), -32768, 32767)
    r_q = np.clip(np.round(rng.normal(0, 1, (total, ants)) * 300.0), -32768, 32767)
    release = len(ws.search(r_i, r_q, n, n // 8, thresh))
    chosen = len(ws.search(r_i, r_q, n, n // 8, thresh, RULE, dc_share=SHARE))
    return (n, ants, thresh), release, chosen


def part_noise(pool):
    tasks = [(seed, n, ants, thresh) for n in (256, 512, 2048) for ants in (2, 4)
             for thresh in NOISE_THRESH for seed in NOISE_SEEDS]
    counts = defaultdict(lambda: [0, 0])
    for key, release, chosen in pool.map(noise_job, tasks, chunksize=1):
        counts[key][0] += release
        counts[key][1] += chosen
    print(f"Noise alone, 300 LSB rms on every antenna, 33 N groups, seeds {NOISE_SEEDS.start} "
          f"to {NOISE_SEEDS.stop - 1}: runs reported, release / chosen")
    for (n, ants, thresh), (release, chosen) in sorted(counts.items()):
        print(f"  N {n:5d}  antennas {ants}  ACQ_THRESH 0x{thresh:04X}  {release:3d} / {chosen:3d}")


# -----------------------------------------------------------------------------
# Acquisition streams
# -----------------------------------------------------------------------------
def stream_job(args):
    seed, kind, n, snr = args
    sc = ws.draw_acq(seed, kind=kind, ants=4, snr=snr, thresh=0.25, n=n)
    sc["multipath"] = False
    r_i, r_q, t0s = ws.acq_stream(sc)
    thresh = int(0.25 * 65536)
    release = ws.search(r_i, r_q, n, sc["l"], thresh)
    chosen = ws.search(r_i, r_q, n, sc["l"], thresh, RULE, dc_share=SHARE)
    same = len(release) == len(chosen) and all(
        a["pre"] == b["pre"] and a["inc"] == b["inc"] for a, b in zip(release, chosen))
    scores = [ws.score_found(f, t0s, n, sc["cfo"]) for f in (release, chosen)]
    return seed, kind, n, snr, same, scores, [f["shifts"] for f in chosen]


def part_streams(pool):
    tasks = [(seed, "equal", n, 5.0) for n in (256, 2048) for seed in range(72000, 72004)]
    tasks += [(seed, "quiet", n, snr) for snr in (5.0, 15.0) for n in (512, 2048)
              for seed in range(74000, 74004)]
    print("Acquisition streams, four antennas, Ta 0.25: found events equal to the release, "
          "misses and worst position error (samples) release / chosen, shifts of the chosen "
          "references")
    for seed, kind, n, snr, same, (rel, got), shifts in pool.map(stream_job, tasks, chunksize=1):
        print(f"  {seed} {kind:6s} N {n:5d} {snr:4.1f} dB  same {str(same):5s}  missed "
              f"{rel['missed']}/{got['missed']}  position {rel['pos']:3d}/{got['pos']:3d}  "
              f"u {shifts}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--part", action="append", choices=["noise", "streams"])
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    parts = dict(noise=part_noise, streams=part_streams)
    with Pool(args.jobs) as pool:
        for part in args.part or ["noise", "streams"]:
            parts[part](pool)


if __name__ == "__main__":
    main()
