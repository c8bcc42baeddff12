#!/usr/bin/env python3
# =============================================================================
# track_gate_study.py : calibration of the tracker usable-symbol gate
# =============================================================================

import argparse
import itertools
import math
import multiprocessing
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from vzmodel import channel  # noqa: E402
from vzmodel import chest as ch  # noqa: E402

L2 = np.vectorize(ch.log2_q10, otypes=[np.int64])

# criterion, fixed before the study: no symbol whose pilots carry noise alone
# may pass on the calibration set; the threshold is the next multiple of STEP
STEP = 64

# held-out realizations: generator seeds no test uses
CAL_SET = 7351
CHECK_SET = 7352

SIZES = (256, 1024, 4096)
SPACINGS = (6, 24)
ANTENNAS = (1, 2, 4)
# noise ratio v of the stored estimate: a preamble, then the steady value of k = 1
V_STATES = (65536, 21845)
# noise of an outage against the power of the stored estimate, dB
RATIOS = (-20, -10, -5, 0, 5, 10, 20, 30)
CHANNELS = ("flat", "exponential")
SIGNAL_SNRS = (-10, -5, 0, 5, 10)
TRIALS = 4000
TRIALS_SHORT = 400
SIGNAL_TRIALS = 1000
BATCH = 500
# exponential channels drawn per batch and shared by its symbols
POOL = 40


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def pilots(n, dsp):
    """Pilot subcarriers of stagger phase 1, the grid points of that phase."""
    gsp = dsp // 3
    ku = 13 * n // 32
    grid = np.arange(-ku, ku + 1, gsp)
    phase = np.mod(grid // gsp, 3)
    return grid[(phase == 1) & (grid != 0)]


def stored(rng, kind, num_ant, n, cols, trials):
    """Channel at the pilots, unit mean power per antenna, POOL realizations shared."""
    if kind == "flat":
        return np.exp(2j * np.pi * rng.uniform(size=(trials, num_ant, 1))) * np.ones(len(cols))
    pool = np.zeros((POOL, len(cols)), complex)
    for i in range(POOL):
        p = channel.exponential_pdp(rng, n // 8, n / 32.0, paths=min(channel.PATHS, n // 8))
        hk = p.response(n)[cols + n // 2]
        pool[i] = hk / math.sqrt(np.mean(np.abs(hk) ** 2))
    return pool[rng.integers(0, POOL, size=(trials, num_ant))]


def statistic(ls, h, v, num_ant):
    """T = 2·s + L2(n) + L2(a) of the specification, per symbol.

    ls, h: (trials, antennas, pilots), in 16-bit mantissa units. |Sφ| is taken
    in floating point, which the CORDIC magnitude with its gain removed matches
    to well below one step of L2.
    """
    count = ls.shape[2]
    sp = (ls * np.conj(h)).sum(axis=(1, 2))
    e = (np.abs(ls - h) ** 2).sum(axis=(1, 2))
    mag = np.round(np.abs(sp)).astype(np.int64)
    s = L2(mag) + ch.log2_q10(65536 + v) - 16384 - L2(np.round(e).astype(np.int64))
    s = np.where(mag == 0, -(1 << 30), s)
    return 2 * s + ch.log2_q10(count) + ch.log2_q10(num_ant)


def cell(args):
    set_seed, index, n, dsp, num_ant, v, level, kind, signal, trials = args
    rng = np.random.default_rng([set_seed, index])
    cols = pilots(n, dsp)
    out = []
    for start in range(0, trials, BATCH):
        size = min(BATCH, trials - start)
        h = stored(rng, kind, num_ant, n, cols, size)
        amp = 2.0 ** 12
        shape = h.shape
        white = (rng.normal(size=shape) + 1j * rng.normal(size=shape)) / math.sqrt(2)
        if signal:
            # a symbol at SNR level: LS = h + noise, stored value with noise v
            sigma = 10.0 ** (-level / 20.0)
            est = (rng.normal(size=shape) + 1j * rng.normal(size=shape)) / math.sqrt(2)
            ls = amp * (h + sigma * white)
            hs = amp * (h + sigma * math.sqrt(v / 65536) * est)
        else:
            # noise alone in place of the signal
            sigma = 10.0 ** (level / 20.0)
            ls = amp * sigma * white
            hs = amp * h
        peak = max(np.abs(ls.real).max(), np.abs(ls.imag).max(), 1.0)
        scale = min(1.0, 32767.0 / peak)
        ls = np.round(ls * scale)
        hs = np.round(hs * scale)
        out.append(statistic(ls, hs, v, num_ant))
    return np.concatenate(out)


def cells(signal):
    levels = SIGNAL_SNRS if signal else RATIOS
    return list(itertools.product(SIZES, SPACINGS, ANTENNAS, V_STATES, levels, CHANNELS))


def run(set_seed, signal, trials, jobs):
    todo = [(set_seed + (1000 if signal else 0), i, *c, signal, trials)
            for i, c in enumerate(cells(signal))]
    with multiprocessing.Pool(jobs) as pool:
        results = pool.map(cell, todo, chunksize=1)
    return dict(zip(cells(signal), results))


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--short", action="store_true", help=f"{TRIALS_SHORT} symbols per cell")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    trials = TRIALS_SHORT if args.short else TRIALS

    cal = run(CAL_SET, False, trials, args.jobs)
    worst_key = max(cal, key=lambda c: cal[c].max())
    worst = int(cal[worst_key].max())
    q_use = (worst // STEP + 1) * STEP
    print(f"criterion: no noise-alone symbol passes, {trials} symbols per cell, "
          f"{len(cal)} cells")
    print(f"largest T of noise alone {worst} (N, D, a, v, dB, channel = {worst_key})")
    print(f"Q_USE = {q_use} (n·a·SNR² >= {2.0 ** (q_use / 1024):.1f})")

    check = run(CHECK_SET, False, trials, args.jobs)
    passed = sum(int((t >= q_use).sum()) for t in check.values())
    total = sum(t.size for t in check.values())
    top = max(int(t.max()) for t in check.values())
    print(f"check set: {passed} of {total} noise-alone symbols pass, largest T {top}")
    if hasattr(ch, "Q_USE") and ch.Q_USE != q_use:
        model = sum(int((t >= ch.Q_USE).sum()) for t in check.values())
        print(f"check set with the model's Q_USE {ch.Q_USE}: {model} pass")

    sig = run(CHECK_SET, True, min(trials, SIGNAL_TRIALS), args.jobs)
    print("\nshare of signal symbols that pass, check set")
    print("N      D   a  " + "".join(f"{s:>8} dB" for s in SIGNAL_SNRS))
    for n, dsp, num_ant in itertools.product(SIZES, SPACINGS, ANTENNAS):
        row = []
        for snr in SIGNAL_SNRS:
            t = np.concatenate([sig[(n, dsp, num_ant, v, snr, kind)]
                                for v in V_STATES for kind in CHANNELS])
            row.append((t >= q_use).mean())
        print(f"{n:<6} {dsp:<3} {num_ant:<2} " + "".join(f"{r:>11.3f}" for r in row))


if __name__ == "__main__":
    main()
