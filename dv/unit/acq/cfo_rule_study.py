# =============================================================================
# cfo_rule_study.py : coarse CFO source level on held-out realizations
# =============================================================================
"""Chooses the reference-coefficient level below which the coarse CFO takes
the run sum of P instead of the P of the reference group.

Streams are built by the acquisition model's frame generator on seeds that
no unit or top-level test uses (SEED_BASE onwards). Each run above the
threshold gives the angle of the run sum and of the reference group's P, and
the coefficient a/b of the reference group. Every candidate level is then
scored by the error of the rule per SNR. Model only, no simulator.
"""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import acq_model as am  # noqa: E402
import cordic_model  # noqa: E402
from vzmodel import channel  # noqa: E402

SEED_BASE = 70000
TA = 32768
HOLD = 16
LEVELS = (0.0, 0.75, 0.8125, 0.875, 0.9375, 2.0)   # 0 is the group alone, 2 the sum alone


# -----------------------------------------------------------------------------
# One preamble after a data symbol
# -----------------------------------------------------------------------------
def stream(n, l, rng, snr_db, cfo, paths):
    parts = [np.zeros(n, complex)]
    body = am.data_body(n, rng)
    parts.append(np.concatenate([body[-l:], body]))
    body = am.preamble_body(n)
    parts.append(np.concatenate([body[-l:], body]))
    for _ in range(2):
        body = am.data_body(n, rng)
        parts.append(np.concatenate([body[-l:], body]))
    parts.append(np.zeros(n, complex))
    clean = np.concatenate(parts)
    total = clean.size
    out_i = np.zeros((total, len(paths)), np.int64)
    out_q = np.zeros((total, len(paths)), np.int64)
    noise = 3000.0 / np.sqrt(10 ** (snr_db / 10.0)) if snr_db is not None else 0.0
    for a, path in enumerate(paths):
        if path is None:
            continue
        y = np.convolve(clean, path.impulse())[:total]
        y *= np.exp(2j * np.pi * cfo * np.arange(total) / n) * 3000.0 * np.exp(2j * np.pi * rng.random())
        y += rng.normal(0, noise / np.sqrt(2), total) + 1j * rng.normal(0, noise / np.sqrt(2), total)
        out_i[:, a] = np.clip(np.round(y.real), -32768, 32767)
        out_q[:, a] = np.clip(np.round(y.imag), -32768, 32767)
    return out_i, out_q


def cfo_of(re, im, n):
    shift = max(0, (abs(int(re)) | abs(int(im))).bit_length() - 16)
    _, _, angle = cordic_model.cordic([int(re) >> shift], [int(im) >> shift], [0], [False], 18, 16, 16)
    inc = (int(angle[0]) << (17 - (n.bit_length() - 1))) & am.MASK32
    return (inc - (1 << 32) if inc >= 1 << 31 else inc) * n / 2 ** 32


def longest_run(out_i, out_q, n):
    pr, pi, r, valid = am.stream_sums(out_i, out_q, n)
    above, prm, pim = am.metric(pr, pi, r, TA)
    above &= valid
    rm = r >> np.maximum(0, am.bitlen(r) - am.NORM_W)
    edges = np.flatnonzero(np.diff(np.concatenate([[0], above.astype(int), [0]])))
    runs = [(a, b) for a, b in zip(edges[::2], edges[1::2]) if HOLD <= b - a <= 2 * n]
    if not runs:
        return None
    start, stop = max(runs, key=lambda run: run[1] - run[0])
    best = group = None
    for k in range(start, stop):
        pair = (am.leading_one(int(prm[k]) ** 2 + int(pim[k]) ** 2), am.leading_one(int(rm[k]) ** 2))
        if best is None or (pair[0][0] and (best[0][0] == 0 or am.ratio_greater(pair, best))):
            best, group = pair, k
    coef = (int(prm[group]) ** 2 + int(pim[group]) ** 2) / int(rm[group]) ** 2
    return (cfo_of(prm[start:stop].sum(), pim[start:stop].sum(), n),
            cfo_of(prm[group], pim[group], n), coef)


# -----------------------------------------------------------------------------
# Sweep
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trials", type=int, default=60)
    args = parser.parse_args()
    seed = SEED_BASE
    print(f"levels {LEVELS} (0: reference group always, 2: run sum always); "
          f"max |error| / rms / count above 0.05 subcarrier")
    for snr in (5, 10, 12, 15, 20, 30, None):
        rows = []
        for n in (256, 1024, 4096):
            for l in (8, n // 4):
                for streams in (1, 2):
                    for multipath in (False, True):
                        if multipath and l < 32:
                            continue
                        for _ in range(args.trials if snr is not None else args.trials // 4):
                            seed += 1
                            rng = np.random.default_rng(seed)
                            cfo = rng.uniform(-0.9, 0.9)
                            paths = [channel.exponential_pdp(rng, min(128, l), l / 4.0)
                                     if multipath else channel.flat() for _ in range(streams)]
                            paths += [None] * (2 - streams)
                            result = longest_run(*stream(n, l, rng, snr, cfo, paths), n)
                            if result is not None:
                                rows.append((result[0] - cfo, result[1] - cfo, result[2]))
        rows = np.array(rows)
        cells = []
        for level in LEVELS:
            err = np.abs(np.where(rows[:, 2] >= level, rows[:, 1], rows[:, 0]))
            cells.append(f"{err.max():.4f}/{np.sqrt((err ** 2).mean()):.4f}/{int((err > 0.05).sum())}")
        label = "noiseless" if snr is None else f"{snr} dB"
        print(f"{label:>9} ({len(rows)} runs, coefficient {rows[:, 2].min():.3f} to "
              f"{rows[:, 2].max():.3f}): " + "  ".join(cells))


if __name__ == "__main__":
    main()
