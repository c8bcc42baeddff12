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

LT = np.array([ch.log2_q10(64 + i) - 6144 for i in range(64)], dtype=np.int64)


def L2(x):
    """log2_q10 of the model on an array of non-negative integers."""
    x = np.asarray(x, dtype=np.int64)
    out = np.zeros(x.shape, dtype=np.int64)
    pos = x > 0
    v = x[pos]
    m = np.floor(np.log2(v.astype(np.float64))).astype(np.int64)
    # float log2 can round up just below a power of two
    m = np.where((v >> np.minimum(m, 62)) == 0, m - 1, m)
    frac = np.where(m >= 6, v >> np.maximum(m - 6, 0), v << np.maximum(6 - m, 0)) & 63
    out[pos] = 1024 * m + LT[frac]
    return out


# criterion, fixed before the study: in every cell at most P_FALSE of the
# symbols whose pilots carry noise alone pass; the threshold is a multiple of STEP
STEP = 64
P_FALSE = 1e-6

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

# tail cells: the fewest pilots, the stored value itself noise (k = 0), and
# stale weights of 2^-7 on all antennas but one
TAIL_CELLS = [(256, 24, 1, 0, level, kind, (0,)) for level in (-5, 0, 5)
              for kind in ("flat", "noise")] + \
             [(256, 24, 1, 1, level, kind, (0,)) for level in (-5, 0, 5)
              for kind in ("flat", "noise")] + \
             [(256, 24, 2, 1, 0, "noise", (0, 7)), (256, 24, 4, 1, 0, "noise", (0, 7, 7, 7)),
              (256, 12, 1, 1, 0, "noise", (0,))]
TAIL_DRAWS = 10_000_000
TAIL_BATCH = 500_000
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
def pilots(n, dsp, stagger=1):
    """Pilot subcarriers of a stagger phase, the grid points of that phase."""
    gsp = dsp // 3
    ku = 13 * n // 32
    grid = np.arange(-ku, ku + 1, gsp)
    phase = np.mod(grid // gsp, 3)
    return grid[(phase == stagger) & (grid != 0)]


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


def statistic(ls, h, v, num_ant, shifts=None):
    """T = 2·s + L2(n) + min(L2(ΣE) - L2(Emax), L2(a)) of the specification.

    ls, h: (trials, antennas, pilots), in 16-bit mantissa units; shifts: u(a).
    |Sφ| is taken in floating point, which the CORDIC magnitude with its gain
    removed matches to well below one step of L2.
    """
    count = ls.shape[2]
    u = np.zeros(num_ant, dtype=np.int64) if shifts is None else np.array(shifts)
    weight = 2.0 ** -u[None, :]
    sp = ((ls * np.conj(h)).sum(axis=2) * weight).sum(axis=1)
    e_ant = np.floor((np.abs(ls - h) ** 2).sum(axis=2) * weight).astype(np.int64)
    e = e_ant.sum(axis=1)
    mag = np.round(np.abs(sp)).astype(np.int64)
    s = L2(mag) + ch.log2_q10(65536 + v) - 16384 - L2(e)
    s = np.where(mag == 0, -(1 << 30), s)
    spread = np.minimum(L2(e) - L2(e_ant.max(axis=1)), ch.log2_q10(num_ant))
    return 2 * s + ch.log2_q10(count) + spread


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


def tail_cell(args):
    """Counts of T at and above every multiple of STEP in a tail cell."""
    set_seed, index, (n, dsp, num_ant, stagger, level, kind, shifts), draws = args
    rng = np.random.default_rng([set_seed, index])
    count = len(pilots(n, dsp, stagger))
    v = 65536
    edges = np.arange(0, 16384, STEP)
    above = np.zeros(edges.size, dtype=np.int64)
    amp = 2.0 ** 12
    for start in range(0, draws, TAIL_BATCH):
        size = min(TAIL_BATCH, draws - start)
        shape = (size, num_ant, count)
        if kind == "flat":
            h = np.exp(2j * np.pi * rng.uniform(size=(size, num_ant, 1))) * np.ones(count)
        else:
            h = (rng.normal(size=shape) + 1j * rng.normal(size=shape)) / math.sqrt(2)
        sigma = 10.0 ** (level / 20.0)
        ls = amp * sigma * (rng.normal(size=shape) + 1j * rng.normal(size=shape)) / math.sqrt(2)
        hs = amp * h
        t = statistic(np.round(ls), np.round(hs), v, num_ant, shifts)
        above += (t[:, None] >= edges[None, :]).sum(axis=0)
    return above


def tail(set_seed, draws, jobs):
    todo = [(set_seed, i, c, draws) for i, c in enumerate(TAIL_CELLS)]
    with multiprocessing.Pool(jobs) as pool:
        return dict(zip(TAIL_CELLS, pool.map(tail_cell, todo, chunksize=1)))


def tail_report(counts, draws, q_use=None):
    edges = np.arange(0, 16384, STEP)
    if q_use is None:
        worst = np.max(np.stack(list(counts.values())), axis=0)
        q_use = int(edges[np.nonzero(worst <= P_FALSE * draws)[0][0]])
    print(f"Q_USE {q_use}: noise-alone passes per cell of {draws} (N, D, a, stagger, dB, "
          "stored, u)")
    for cell_key, above in counts.items():
        print(f"  {cell_key}: {int(above[q_use // STEP])}")
    return q_use


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--short", action="store_true", help=f"{TRIALS_SHORT} symbols per cell")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--draws", type=int, default=TAIL_DRAWS, help="symbols per tail cell")
    args = parser.parse_args()
    trials = TRIALS_SHORT if args.short else TRIALS

    print(f"criterion: at most {P_FALSE} of the noise-alone symbols of a tail cell pass, "
          f"{args.draws} per cell")
    q_use = tail_report(tail(CAL_SET, args.draws, args.jobs), args.draws)
    print("check set")
    tail_report(tail(CHECK_SET, args.draws, args.jobs), args.draws, q_use)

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
