# =============================================================================
# cfo_rule_study.py : coarse CFO rules on held-out channel realizations
# =============================================================================
"""Coarse CFO error of the reference-group rule of the specification and of
the former run-sum rule, from the model alone, on seeds that no unit test
uses. Noiseless streams take one path or the 15-path exponential channel
with every delay below min(128, L), and AWGN streams the conditions of the
timing error bound."""

import argparse
import multiprocessing
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parents[1] / "model")]

import acq_model as am  # noqa: E402
import cordic_model  # noqa: E402
from vzmodel import channel  # noqa: E402

SIZES = (256, 512, 1024, 2048, 4096)
THRESH = 0x8000
PLATEAU = 16
TRMS = 12.0
NOISELESS_BOUND = 0.0005
AWGN_BOUND = 0.05
SNRS = (5, 10, 20, 30)


# -----------------------------------------------------------------------------
# Both rules on one stream
# -----------------------------------------------------------------------------
def run_sum_inc(prm, pim, window, n):
    """Former rule: angle of the P mantissas summed over the first 2N + 1
    groups of the run."""
    groups = window[:2 * n + 1]
    s_re = int(np.sum(prm[groups]))
    s_im = int(np.sum(pim[groups]))
    shift = max(0, (abs(s_re) | abs(s_im)).bit_length() - am.CFO_NORM_W)
    _, _, ang = cordic_model.cordic([s_re >> shift], [s_im >> shift], [0], [False], 18, 16, 16)
    return (int(ang[0]) << (17 - (n.bit_length() - 1))) & am.MASK32


def s32(x):
    x &= am.MASK32
    return x - 2 ** 32 if x >= 2 ** 31 else x


def errors(r_i, r_q, t0s, n, l, cfo):
    """CFO errors (new rule, old rule) of each preamble, None when it is not
    found within N/4 or an extra event is reported."""
    pr, pi, r, valid = am.stream_sums(r_i, r_q, n)
    above, prm, pim = am.metric(pr, pi, r, THRESH)
    rm = r >> np.maximum(0, am.bitlen(r) - am.NORM_W)
    total = len(above)
    found, _ = am.run_logic(list(range(total)), above, valid, prm, pim, rm, PLATEAU,
                            np.full(total, n), l, np.ones(total, dtype=bool), [])
    out = []
    for t0 in t0s:
        near = [f for f in found if abs(s32(f["pre"] - t0)) <= n // 4]
        if len(near) != 1:
            return None
        f = near[0]
        new = s32(f["inc"]) * n / 2 ** 32 - cfo
        old = s32(run_sum_inc(prm, pim, f["window"], n)) * n / 2 ** 32 - cfo
        out.append((new, old))
    if len(found) != len(t0s):
        return None
    return out


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def noiseless_case(args):
    n, kind, seed = args
    rng = np.random.default_rng(seed)
    ants = 2 if seed % 2 == 0 else 4
    l = n // 32 if kind == "one path, L N/32" else n // 4
    paths = None
    if kind.startswith("15 paths"):
        spacing = "uniform" if kind.endswith("uniform") else "random"
        paths = [channel.exponential_pdp(rng, min(128, l), TRMS, spacing=spacing).impulse()
                 for _ in range(ants)]
    cfo = float(rng.uniform(-0.9, 0.9))
    lead = int(rng.integers(n, 2 * n))
    r_i, r_q, t0s = am.make_stream(n, l, 1, 2, lead, rng, np.inf, cfo, ants, tail=n, head=1,
                                   paths=paths)
    return (n, kind), errors(r_i, r_q, t0s, n, l, cfo)


def awgn_case(args):
    n, snr, seed = args
    rng = np.random.default_rng(seed)
    ants = 2 if seed % 2 == 0 else 4
    out = []
    for l in (max(8, n // 32), n // 4):
        cfo = float(rng.uniform(-0.9, 0.9))
        lead = int(rng.integers(n, 2 * n))
        head = int(seed % 3 == 0)
        r_i, r_q, t0s = am.make_stream(n, l, 1, 2, lead, rng, snr, cfo, ants, tail=n, head=head)
        out.append(errors(r_i, r_q, t0s, n, l, cfo))
    return (n, snr), out


def worst(rows):
    new = max(abs(e[0]) for e in rows)
    old = max(abs(e[1]) for e in rows)
    return new, old


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", type=int, default=40, help="realizations per case")
    parser.add_argument("--first-seed", type=int, default=3000)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--sizes", type=int, nargs="*", default=SIZES)
    opts = parser.parse_args()
    seeds = range(opts.first_seed, opts.first_seed + opts.seeds)
    kinds = ("one path, L N/4", "one path, L N/32", "15 paths", "15 paths, uniform")
    failed = False

    with multiprocessing.Pool(opts.jobs) as pool:
        results = pool.map(noiseless_case, [(n, k, s) for n in opts.sizes for k in kinds
                                            for s in seeds])
        awgn = pool.map(awgn_case, [(n, snr, s) for n in opts.sizes for snr in SNRS
                                    for s in seeds[:max(1, opts.seeds // 4)]])

    print(f"Noiseless, worst |CFO error| in subcarriers over {opts.seeds} realizations "
          f"of two preambles each (bound {NOISELESS_BOUND})")
    print(f"{'N':>6}  {'channel':<17}  {'reference group':>15}  {'run sum':>9}  {'lost':>4}")
    for n in opts.sizes:
        for kind in kinds:
            got = [r for key, r in results if key == (n, kind)]
            lost = sum(r is None for r in got)
            rows = [e for r in got if r is not None for e in r]
            new, old = worst(rows) if rows else (float("nan"), float("nan"))
            failed |= lost > 0 or not new <= NOISELESS_BOUND
            print(f"{n:>6}  {kind:<17}  {new:>15.6f}  {old:>9.6f}  {lost:>4}")

    print()
    print(f"AWGN 5 to 30 dB, L of N/32 and N/4, worst |CFO error| (bound {AWGN_BOUND})")
    print(f"{'N':>6}  {'SNR':>4}  {'reference group':>15}  {'run sum':>9}  {'lost':>4}")
    for n in opts.sizes:
        for snr in SNRS:
            got = [r for key, rs in awgn if key == (n, snr) for r in rs]
            lost = sum(r is None for r in got)
            rows = [e for r in got if r is not None for e in r]
            new, old = worst(rows) if rows else (float("nan"), float("nan"))
            failed |= lost > 0 or not new <= AWGN_BOUND
            print(f"{n:>6}  {snr:>4}  {new:>15.6f}  {old:>9.6f}  {lost:>4}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
