# =============================================================================
# dc_pulse_study.py : DC share test of search runs against settling offsets
# =============================================================================
"""Search runs on DC changes and on preambles, through the search gear.

The DC share of a group is max(|D_cur|^2, |D_half|^2) / ((N/2) R), with D the
sum of the samples of a half window over all antennas. A run is no preamble
when one of its groups reaches the level. The level is chosen on the
calibration cases and then measured on the held-out target case (13 pulses of
5 % of full scale on one antenna, noise of 300 LSB rms per component).
"""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "acq"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import acq_model as am  # noqa: E402
from vzmodel import channel  # noqa: E402

PLATEAU = 16
FULL_SCALE = 1 << 15
SEARCH_GEAR = 6
NORM_W = 17
BLOCK = 512
LEVEL = 1 / 8


# -----------------------------------------------------------------------------
# Float models of the removal and of the search
# -----------------------------------------------------------------------------
def lowpass(x, shifts):
    """Estimate read with each sample of x (runs x time), one shift per sample."""
    est = np.zeros(x.shape, complex)
    state = np.zeros(x.shape[0], complex)
    start = 0
    while start < x.shape[1]:
        stop = min(start + BLOCK, x.shape[1])
        shift = shifts[start]
        stop = start + int(np.argmax(np.append(shifts[start:stop] != shift, True)))
        alpha = 2.0 ** -shift
        t = np.arange(stop - start)
        weighted = np.cumsum(alpha * x[:, start:stop] * (1 - alpha) ** -(t + 1), axis=1)
        weighted = np.concatenate([np.zeros((x.shape[0], 1)), weighted[:, :-1]], axis=1)
        est[:, start:stop] = (1 - alpha) ** t * (state[:, None] + weighted)
        state = est[:, stop - 1] + alpha * (x[:, stop - 1] - est[:, stop - 1])
        start = stop
    return est


def remove(x, n, gear=SEARCH_GEAR):
    return x - lowpass(x, np.full(x.shape[1], gear + int(np.log2(n)) - 8))


def window_sum(v, half):
    total = np.concatenate([[0], np.cumsum(v)])
    out = np.zeros(v.shape, v.dtype)
    out[half - 1:] = total[half:] - total[:-half]
    return out


def search(y, n, ta=0.25, level=None):
    """Reported runs of antennas x time samples y: (first group, eps, largest share)."""
    half = n // 2
    cur, old = y[:, half:], y[:, :-half]
    p = window_sum(np.sum(cur * np.conj(old), axis=0), half)
    r = np.maximum(window_sum(np.sum(np.abs(cur) ** 2, axis=0), half),
                   window_sum(np.sum(np.abs(old) ** 2, axis=0), half))
    dc = np.maximum(np.abs(window_sum(np.sum(cur, axis=0), half)) ** 2,
                    np.abs(window_sum(np.sum(old, axis=0), half)) ** 2)
    p[:half], r[:half] = 0, 0
    share = dc / np.maximum(half * r, 1e-9)
    ratio = np.abs(p) / np.maximum(r, 1e-9)
    scale = 2.0 ** -np.maximum(0, np.floor(np.log2(np.maximum(r, 1))) + 1 - NORM_W)
    above = (ratio >= ta) & (r > 0)
    runs = []
    edges = np.flatnonzero(np.diff(np.concatenate([[0], above.astype(int), [0]])))
    for start, end in zip(edges[::2], edges[1::2]):
        if not PLATEAU <= end - start <= 2 * n:
            continue
        if level is not None and share[start:end].max() >= level:
            continue
        best = start + int(np.argmax(ratio[start:end]))
        source = p[best] if ratio[best] ** 2 >= 0.75 else np.sum((p * scale)[start:start + 2 * n + 1])
        runs.append((start + half, float(np.angle(source) / np.pi), share[start:end].max()))
    return runs


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def noise(rng, antennas, total, rms):
    return rms * (rng.standard_normal((antennas, total)) + 1j * rng.standard_normal((antennas, total)))


def pulses(rng, n, antennas, rms, amplitude, count=13):
    """count DC pulses on antenna 0, 3N apart, widths N/2 - 3N/16 to N/2 + 3N/16."""
    lead = 2 * n
    x = noise(rng, antennas, lead + count * 3 * n + 2 * n, rms)
    offset = amplitude * FULL_SCALE * np.exp(2j * np.pi * rng.random())
    for j, width in enumerate(np.round(np.linspace(5 / 16, 11 / 16, count) * n).astype(int)):
        x[0, lead + 3 * n * j:lead + 3 * n * j + width] += offset
    return x


def slow_changes(rng, n, antennas, rms, amplitude, kind, count=6):
    """Finite rises (time constant N/8 to N), ramps of N/4 to 2N and double steps."""
    lead, spacing = 2 * n, 6 * n
    x = noise(rng, antennas, lead + count * spacing + 2 * n, rms)
    offset = amplitude * FULL_SCALE * np.exp(2j * np.pi * rng.random())
    level = np.zeros(x.shape[1], complex)
    for j in range(count):
        t = np.arange(x.shape[1] - lead - spacing * j)
        scale = 2.0 ** (j % 4 - 3)
        if kind == "rise":
            shape = 1 - np.exp(-t / (scale * n))
        elif kind == "ramp":
            shape = np.minimum(t / (2 * scale * n), 1)
        else:
            shape = 0.5 * (t >= 0) + 0.5 * (t >= (0.25 + 0.125 * (j % 4)) * n)
        level[lead + spacing * j:] += offset * shape * (-1) ** j
    x[0] += level
    return x


def preambles(rng, n, l, antennas, snr_db, cfo, dispersive):
    paths = None
    if dispersive:
        paths = [channel.exponential_pdp(rng, max(2, l), l / 4).impulse() for _ in range(antennas)]
    out_i, out_q, t0s = am.make_stream(n, l, 3, 2, 2 * n, rng, snr_db, cfo, antennas,
                                       head=2, paths=paths)
    offsets = 0.04 * FULL_SCALE * np.exp(2j * np.pi * rng.random(antennas))
    return (out_i + 1j * out_q).T + offsets[:, None], t0s


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
def near(run, t0s, n):
    return any(abs(run[0] - (t0 + n)) < n for t0 in t0s)


def calibration():
    for ta in (0.25, 0.20, 0.1353):
        rng = np.random.default_rng(91000)
        lowest, runs, kept, quiet = np.inf, 0, 0, 0
        for n in (256, 512, 1024):
            for antennas in (2, 4):
                for rms in (150.0, 300.0, 600.0):
                    for amplitude in (0.0, 0.02, 0.05, 0.1, 0.3):
                        y = remove(pulses(rng, n, antennas, rms, amplitude), n)
                        if amplitude == 0.0:
                            quiet += len(search(y, n, ta, LEVEL))
                            continue
                        found = search(y, n, ta)
                        runs += len(found)
                        kept += len(search(y, n, ta, LEVEL))
                        lowest = min([lowest] + [run[2] for run in found])
        print(f"pulses, Ta {ta}: {runs} runs without the test, {kept} with it "
              f"({quiet} on noise alone), lowest largest share {lowest:.3f}")
    rng = np.random.default_rng(91500)
    for ta in (0.25, 0.10):
        lowest, runs, kept, quiet = np.inf, 0, 0, 0
        for kind in ("rise", "ramp", "double"):
            for n in (256, 1024):
                for rms in (150.0, 300.0):
                    for amplitude in (0.0, 0.05, 0.1):
                        y = remove(slow_changes(rng, n, 2, rms, amplitude, kind), n)
                        found = search(y, n, ta)
                        if amplitude == 0.0:
                            quiet += len(search(y, n, ta, LEVEL))
                            continue
                        runs += len(found)
                        kept += len(search(y, n, ta, LEVEL))
                        lowest = min([lowest] + [run[2] for run in found])
        print(f"slow changes, Ta {ta}: {runs} runs without the test, {kept} with it "
              f"({quiet} on noise alone), lowest largest share {lowest:.3f}")
    rng = np.random.default_rng(93000)
    highest, count, lost = 0.0, 0, 0
    for n in (256, 512, 1024, 4096):
        for l in (8, n // 8, n // 4):
            for snr in (5, 10, 30):
                for cfo in (-0.9, -0.6, 0.0, 0.45, 0.9):
                    for antennas in (1, 2, 4):
                        x, t0s = preambles(rng, n, l, antennas, snr, cfo, n <= 1024 and l >= 32)
                        y = remove(x, n)
                        found = [run for run in search(y, n) if near(run, t0s, n)]
                        count += len(found)
                        lost += len(found) - len([run for run in search(y, n, level=LEVEL)
                                                  if near(run, t0s, n)])
                        highest = max([highest] + [run[2] for run in found])
    print(f"preambles: {count} runs, {lost} dropped by the test, "
          f"highest largest share {highest:.4f}")


def target():
    rng = np.random.default_rng(92000)
    for n in (256, 512):
        for antennas in (2, 4):
            y = remove(pulses(rng, n, antennas, 300.0, 0.05), n)
            print(f"target N {n} {antennas} antennas: {len(search(y, n))} runs in 13 pulses "
                  f"without the test, {len(search(y, n, level=LEVEL))} with it")


if __name__ == "__main__":
    calibration()
    target()
