#!/usr/bin/env python3
# =============================================================================
# dft_study.py : margins and edge band of the DFT interpolation mode
# =============================================================================

import argparse
import multiprocessing
import os
import pathlib
import sys

# one thread per process, so that --jobs bounds the cores taken
os.environ.setdefault("OMP_NUM_THREADS", "1")
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from vzmodel import channel, dft_float, rx_float, tx  # noqa: E402

# conditions
SIZES = (1024, 4096)
SPACINGS = (6, 12)
SNRS = (5, 10, 15, 20, 25, 30)
NUM_ANT = 4
PREFIX = 256
SUBBLOCK = 16
BACKOFF = 8
SYMBOLS = 8
SNAPSHOTS = (0, 4)

# held-out and target realizations: seeds of their own
HELD_OUT = range(5000, 5050)
TARGET = range(6000, 6050)
SANITY = range(7000, 7050)

# candidates, and the reset values the specification held before the study
PROVISIONAL = (8, 16, 16)
PRE = (0, 2, 4, 6, 8, 12, 16, 24, 32)
POST = tuple(range(0, 129, 4))
EDGE_MAX = 256

# Test channel of the correlator section. The delay spread handed to the set
# is the true reference delay spread D_ref of that section (the paths at and
# beyond it hold under 5 % of the power), the largest of the four antennas,
# which is the value the correlator's estimate aims at. The window offset x
# is the one window placement gives for that spread at the reset backoff.
MAX_DELAY = 128
TRMS = 12.0
LEVEL = 10 ** -1.3


def placement(spread):
    """Window offset into the prefix from window placement at the reset backoff."""
    guard = min(spread + SUBBLOCK // 2, (spread + PREFIX) // 2)
    return PREFIX - min(PREFIX, max(PREFIX - BACKOFF, guard))


# -----------------------------------------------------------------------------
# One realization
# -----------------------------------------------------------------------------


def snapshots(seed, n, d, snr, preamble_only=False):
    """Grid, cubic estimate and true response of every snapshot symbol."""
    rng = np.random.default_rng(seed)
    paths = [channel.exponential_pdp(rng, MAX_DELAY, TRMS, spacing="uniform")
             for _ in range(NUM_ANT)]
    spread = max(p.residual_delay(LEVEL) for p in paths)
    offset = placement(spread)
    cfg = tx.Config(n=n, l=PREFIX, b=SUBBLOCK, d=d, bits=4, k=SYMBOLS)
    samples, symbols = tx.Transmitter(seed).frames([cfg])
    rows = channel.Link(paths, snr_db=snr, seed=seed).apply(samples)
    receiver = rx_float.FloatReceiver(rows, backoff=offset, time_shift=1)
    grid = receiver.grid
    k = tx.subcarriers(n)
    truth = np.stack([p.response(n) * np.exp(-2j * np.pi * k * offset / n) for p in paths])
    for sym in symbols:
        if preamble_only and not sym.is_preamble:
            break
        spectra = receiver.spectra(sym)
        if sym.is_preamble:
            grid.preamble(cfg, spectra)
        else:
            grid.update(sym.index, spectra)
        if sym.index in SNAPSHOTS:
            yield grid, grid.interpolate(), truth, spread, offset, paths


def window_errors(n, d, grid, cubic, truth, spread, offset):
    """Squared error per subcarrier of every (pre, post) window, summed over antennas."""
    spacing = d // 3
    impulse = dft_float.response(n, spacing, grid.grid_k, grid.grid, grid.slope,
                                 cubic[:, n // 2])
    turn = np.exp(1j * grid.slope * tx.subcarriers(n))
    out = np.empty((len(PRE), len(POST), n))
    for row, pre in enumerate(PRE):
        delays = dft_float.window(n, grid.slope, offset, spread, pre, POST[-1])
        assert delays.size <= n // spacing
        taps = impulse[:, delays % (n // spacing)]
        ends = delays[0] + pre + spread + np.array(POST)
        batch = taps[None, :, :] * (delays[None, :] <= ends[:, None])[:, None, :]
        est = dft_float.forward(n, spacing, batch, delays) * turn
        out[row] = (np.abs(est - truth[None]) ** 2).sum(axis=1)
    return out


def by_edge_distance(n, values):
    """Sums over the used subcarriers at each distance Ku - |k| from the band edge."""
    ku = 13 * n // 32
    k = tx.subcarriers(n)
    used = tx.used_mask(n)
    dist = ku - np.abs(k[used])
    out = np.zeros(values.shape[:-1] + (ku,))
    np.add.at(out.T, dist, values[..., used].T)
    return out


def cell(args):
    """Error sums by window and edge distance, cubic and power, over a seed set."""
    seeds, n, d, snr = args
    dft = cubic_err = power = 0
    for seed in seeds:
        for grid, cubic, truth, spread, offset, _ in snapshots(seed, n, d, snr):
            dft = dft + by_edge_distance(n, window_errors(n, d, grid, cubic, truth, spread,
                                                          offset))
            cubic_err = cubic_err + by_edge_distance(n, (np.abs(cubic - truth) ** 2).sum(0))
            power = power + by_edge_distance(n, (np.abs(truth) ** 2).sum(0))
    return dft, cubic_err, power.sum()


def edge_db(dft, cubic, power):
    """Error in dB of every window and edge band 0 to EDGE_MAX."""
    inside = dft.sum(-1)[..., None] - np.cumsum(dft, -1)[..., :EDGE_MAX]
    outside = np.cumsum(cubic)[:EDGE_MAX]
    total = np.concatenate([dft.sum(-1)[..., None], inside + outside], axis=-1)
    return 10 * np.log10(total / power)


def run(seeds, pool):
    keys = [(n, d, snr) for n in SIZES for d in SPACINGS for snr in SNRS]
    return dict(zip(keys, pool.map(cell, [(seeds, *key) for key in keys])))


# -----------------------------------------------------------------------------
# Float chain against the plan's figures
# -----------------------------------------------------------------------------


def sanity():
    print("preamble LS grid, whole delay range kept (pre 2, tau 127, post 2), no edge band")
    print("N     D   SNR   cubic   DFT  (dB of |H|^2)")
    for n, d in ((1024, 12), (1024, 6), (4096, 6)):
        for snr in (None, 15):
            err = np.zeros(2)
            power = 0.0
            for seed in SANITY:
                for grid, cubic, truth, _, offset, paths in snapshots(seed, n, d, snr, True):
                    est = dft_float.dft_set(n, d // 3, grid.grid_k, grid.grid, grid.slope,
                                            cubic[:, n // 2], offset, MAX_DELAY - 1, 2, 2)
                    used = tx.used_mask(n)
                    err += [np.sum(np.abs(e - truth)[:, used] ** 2) for e in (cubic, est)]
                    power += np.sum(np.abs(truth[:, used]) ** 2)
            cubic_db, dft_db = 10 * np.log10(err / power)
            label = "inf" if snr is None else str(snr)
            print(f"{n:<5d} {d:<3d} {label:>3s}  {cubic_db:6.1f} {dft_db:6.1f}")


# -----------------------------------------------------------------------------
# Choice and target figures
# -----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--sanity", action="store_true", help="plan comparison only")
    args = parser.parse_args()
    sanity()
    if args.sanity:
        return

    with multiprocessing.Pool(args.jobs) as pool:
        held = run(HELD_OUT, pool)
        scores = np.mean([edge_db(*v) for v in held.values()], axis=0)
        pre_i, post_i, edge = np.unravel_index(np.argmin(scores), scores.shape)
        pre, post = PRE[pre_i], POST[post_i]
        print(f"\nheld-out seeds {HELD_OUT.start} to {HELD_OUT.stop - 1}, criterion: least mean "
              f"error in dB over {len(held)} cells")
        print(f"chosen: pre {pre} samples, post {post} samples, edge band {edge} subcarriers")
        other = scores[PRE.index(PROVISIONAL[0]), POST.index(PROVISIONAL[1]), PROVISIONAL[2]]
        print(f"mean error {scores[pre_i, post_i, edge]:.2f} dB, at pre {PROVISIONAL[0]}, post "
              f"{PROVISIONAL[1]}, edge {PROVISIONAL[2]} {other:.2f} dB")
        print("N     D   SNR   cubic   DFT  gain (held-out, dB)")
        for (n, d, snr), (dft, cubic, power) in held.items():
            cubic_db = 10 * np.log10(cubic.sum() / power)
            dft_db = edge_db(dft, cubic, power)[pre_i, post_i, edge]
            print(f"{n:<5d} {d:<3d} {snr:3d}  {cubic_db:6.1f} {dft_db:6.1f} "
                  f"{cubic_db - dft_db:5.1f}")

        print(f"\ntarget seeds {TARGET.start} to {TARGET.stop - 1}, float chain at the chosen "
              "values")
        print("N     D   SNR   cubic   DFT  gain  least gain")
        goals = {(1024, 6): 2, (1024, 12): 0, (4096, 6): 6}
        jobs = [(TARGET, n, d, 15) for n, d in goals]
        for (n, d), (dft, cubic, power) in zip(goals, pool.map(cell, jobs)):
            cubic_db = 10 * np.log10(cubic.sum() / power)
            dft_db = edge_db(dft, cubic, power)[pre_i, post_i, edge]
            gain = cubic_db - dft_db
            verdict = "met" if gain >= goals[n, d] else "missed"
            print(f"{n:<5d} {d:<3d} {15:3d}  {cubic_db:6.1f} {dft_db:6.1f} "
                  f"{gain:5.1f}  {goals[n, d]:d} {verdict}")


if __name__ == "__main__":
    main()
