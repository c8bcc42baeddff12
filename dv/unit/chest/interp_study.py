#!/usr/bin/env python3
# =============================================================================
# interp_study.py : linear against cubic interpolation, exact grid values
# =============================================================================

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from vzmodel import channel, rx_float, tx  # noqa: E402


def linear(k, grid_k, values, slope):
    flat = values * np.exp(-1j * slope * grid_k)[None, :]
    out = np.array([np.interp(k, grid_k, row.real) + 1j * np.interp(k, grid_k, row.imag)
                    for row in flat])
    return out * np.exp(1j * slope * k)[None, :]


def errors(n, d, num_ant, backoff, rule):
    """Worst estimate error in dB of the peak response: next to 0, band edges, elsewhere."""
    gsp = d // 3
    ku = 13 * n // 32
    k = tx.subcarriers(n)
    paths = channel.two_path(np.random.default_rng(n), num_ant)
    h = np.stack([p.response(n) * np.exp(-2j * np.pi * k * backoff / n) for p in paths])
    pre = tx.preamble_mask(n)
    slope = rx_float.preamble_slope(k[pre], h[:, pre])
    keep = pre & (k % gsp == 0)
    est = rule(k, k[keep], h[:, keep], slope)
    used = tx.used_mask(n)
    err = (np.abs(est - h) / np.abs(h).max(axis=1, keepdims=True))[:, used]
    ku_k = k[used]
    zero = np.abs(ku_k) < 2 * gsp
    edge = np.abs(ku_k) > ku - gsp
    inner = ~zero & ~edge
    return [20 * np.log10(err[:, pick].max()) for pick in (zero, edge, inner)]


def main():
    print("N     antennas  rule    next to 0  band edge  elsewhere  (dB of peak |H|)")
    for n in (256, 4096):
        for num_ant in (2, 4):
            for name, rule in (("linear", linear), ("cubic", rx_float.interpolate_grid)):
                zero, edge, inner = errors(n, 24, num_ant, 32, rule)
                print(f"{n:<5d} {num_ant:<9d} {name:<7s} {zero:9.1f}  {edge:9.1f}  {inner:9.1f}")


if __name__ == "__main__":
    main()
