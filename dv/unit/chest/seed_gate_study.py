#!/usr/bin/env python3
# =============================================================================
# seed_gate_study.py : calibration of the rate-seed gate and x_max
# =============================================================================

import itertools
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from vzmodel import channel  # noqa: E402
from vzmodel import chest as ch  # noqa: E402

M32 = (1 << 32) - 1

# criteria, fixed before the study
E_SEED = 0.3        # band-edge rate error of a taken seed, rad per symbol
P_BAD = 0.01        # largest share of a cell's seeds taken beyond E_SEED
E_PHASE = 0.004     # common-phase rate error, rad per symbol
X_STEP = 0.05
X_CEIL = 0.4
T_FRAC = 12
T_MAX = 1023

# held-out realizations: generator seeds no test uses
CAL_SET = 7331
CHECK_SET = 7332

SIZES = (256, 1024, 4096)
SPACINGS = (6, 24)
ANTENNAS = (1, 4)
SNRS = (5, 10, 15, 20, 30, None)
DISTANCES = (1, 2, 4)
CHANNELS = ("flat", "two-path", "exponential")
TRIALS = 150


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
REFERENCE = {}


def reference(n):
    if n not in REFERENCE:
        REFERENCE[n] = ch.Chest.reference(n)
    return REFERENCE[n]


def response(path, n):
    """Frequency response in natural subcarrier order, as Multipath.response."""
    impulse = np.zeros(n, complex)
    np.add.at(impulse, path.delays, path.taps)
    return np.fft.fftshift(np.fft.fft(impulse))


def channel_response(rng, kind, num_ant, n, prefix):
    if kind == "flat":
        return np.stack([np.full(n, np.exp(2j * np.pi * rng.uniform())) for _ in range(num_ant)])
    if kind == "two-path":
        paths = channel.two_path(rng, num_ant)
    else:
        paths = [channel.exponential_pdp(rng, prefix, prefix / 4.0,
                                         paths=min(channel.PATHS, prefix))
                 for _ in range(num_ant)]
    return np.stack([response(p, n) for p in paths])


def block_float(y):
    """16-bit mantissas with the peak in [2^14, 2^15) and the block exponent."""
    peak = max(np.abs(y.real).max(), np.abs(y.imag).max())
    bexp = int(np.floor(np.log2(peak))) - 14
    m = np.round(y / 2.0 ** bexp)
    return (np.clip(m.real, -32768, 32767).astype(np.int64),
            np.clip(m.imag, -32768, 32767).astype(np.int64), bexp)


def spectrum(rng, h, n, delay, phase, snr, pilots, eps, drift_inside):
    """Received mantissas (N, antennas) of a preamble (pilots None) or data symbol.

    The sampling drift inside the symbol turns subcarrier k by up to pi*k*eps
    either side of its centre, which leaves interference of power (pi*k*eps)^2/3
    of the subcarrier's own, taken here as Gaussian.
    """
    k = np.arange(-n // 2, n // 2)
    ku = 13 * n // 32
    used = (np.abs(k) >= 1) & (np.abs(k) <= ku)
    ref = reference(n)
    x = np.zeros(n, complex)
    if pilots is None:
        pick = used & (k % 2 == 0)
        x[pick] = ref[pick]
    else:
        levels = np.arange(-31, 32, 2) * math.sqrt(3.0 / (2 * (32 * 32 - 1)))
        x[used] = rng.choice(levels, used.sum()) + 1j * rng.choice(levels, used.sum())
        x[pilots] = ref[pilots]
    y = h * (x * np.exp(-2j * np.pi * k * delay / n + 1j * phase))[None, :]
    ici = np.abs(y) * np.abs(np.pi * k * eps) / math.sqrt(6) if drift_inside else 0.0
    y = y + ici * (rng.normal(size=y.shape) + 1j * rng.normal(size=y.shape))
    if snr is not None:
        sigma = 10 ** (-snr / 20.0) / math.sqrt(2)
        y = y + sigma * (rng.normal(size=y.shape) + 1j * rng.normal(size=y.shape))
    return block_float(y.T)


# -----------------------------------------------------------------------------
# Seed arithmetic of the specification
# -----------------------------------------------------------------------------
def norm17(re, im):
    bits = max((re ^ (re >> 63)).bit_length(), (im ^ (im >> 63)).bit_length())
    shift = max(0, bits - 17)
    return re >> shift, im >> shift


def seed(rng, n, dsp, num_ant, snr, dist, drift_inside=True):
    log2n = n.bit_length() - 1
    gsp = dsp // 3
    log2g = gsp.bit_length() - 1
    ku = 13 * n // 32
    prefix = int(rng.choice((n // 32, n // 8, n // 4)))
    eps_max = min(400e-6, 0.5 / (n + prefix))
    eps = rng.uniform(-eps_max, eps_max)
    drift = eps * (n + prefix)
    phase_step = rng.uniform(-0.02, 0.02)
    stagger = int(rng.integers(0, 3))
    kind = CHANNELS[int(rng.integers(0, len(CHANNELS)))]
    h = channel_response(rng, kind, num_ant, n, prefix)
    k = np.arange(-n // 2, n // 2)
    pilots = (np.abs(k) >= 1) & (np.abs(k) <= ku) & (np.mod(k - stagger * gsp, dsp) == 0)
    delay = rng.uniform(0, 8)
    phase = rng.uniform(0, 2 * np.pi)
    ri, rq, b_rec = spectrum(rng, h, n, delay, phase, snr, pilots, eps, drift_inside)
    pi_, pq, b_pre = spectrum(rng, h, n, delay + dist * drift, phase + dist * phase_step,
                              snr, None, eps, drift_inside)

    # stored pilots and preamble values at the grid points of the record
    ref = reference(n)[:, None]
    grid = np.arange(-ku, ku + 1, gsp)
    gk = grid[(np.mod(grid >> log2g, 3) == stagger) & (grid != 0)]
    idx = gk + n // 2
    wi, wq = ch._sat(ref[idx] * ri[idx], 16), ch._sat(ref[idx] * rq[idx], 16)
    li, lq = ch._sat(ref[idx] * pi_[idx], 16), ch._sat(ref[idx] * pq[idx], 16)

    # alignment without moves, never scaled up
    db = max(-15, min(0, b_rec - b_pre))
    sh = 16 - db
    c16 = 1 << 16
    ai = ch._sat((wi * c16 + (1 << (sh - 1))) >> sh, 16)
    aq = ch._sat((wq * c16 + (1 << (sh - 1))) >> sh, 16)
    zi = (li * ai + lq * aq).sum(axis=1)
    zq = (lq * ai - li * aq).sum(axis=1)
    ti = ch._sat((zi + (1 << 15)) >> 16, 18)
    tq = ch._sat((zq + (1 << 15)) >> 16, 18)

    # pair sums, odd pairs apart
    lag = dsp << max(0, log2n - log2g - 5)
    prev = np.searchsorted(gk, gk - lag)
    ok = (prev < gk.size) & (gk[np.minimum(prev, gk.size - 1)] == gk - lag)
    up, lo = np.nonzero(ok)[0], prev[ok]
    pr = ti[up] * ti[lo] + tq[up] * tq[lo]
    pj = tq[up] * ti[lo] - ti[up] * tq[lo]
    sd = (int(pr.sum()), int(pj.sum()))
    sd1 = (int(pr[1::2].sum()), int(pj[1::2].sum()))
    sd0 = (sd[0] - sd1[0], sd[1] - sd1[1])
    a0, b0 = norm17(*sd0)
    a1, b1 = norm17(*sd1)
    xr = a0 * a1 + b0 * b1
    xi = b0 * a1 - a0 * b1
    need = math.ceil((abs(xi) << T_FRAC) / xr) if xr > 0 else T_MAX + 1

    _, ang_d, _ = ch.angle_of(*sd)
    e_r = ch._wrap(((ang_d * 21846) >> (8 + log2g + max(0, log2n - log2g - 5))) & M32, 32)
    shift = dist.bit_length() - 1
    rho = e_r >> shift
    bound = 1 << min(22, 32 - log2n)
    in_bound = -bound < rho < bound

    # common-phase seed with the slope removed to first order
    z0 = (int(zi.sum()), int(zq.sum()))
    z1 = (int((gk * ti).sum()), int((gk * tq).sum()))
    c = (e_r * ch.TWO_PI_Q13) >> 16
    _, beta, _ = ch.angle_of((z0[0] << 13) + c * z1[1], (z0[1] << 13) - c * z1[0])
    rho_p = ch._wrap(((beta << 8) >> shift) & M32, 32)

    rho_true = -drift * 2.0 ** 32 / n
    rate_err = abs(rho - rho_true) * 2 * np.pi * ku / 2.0 ** 32
    phase_err = abs(np.angle(np.exp(1j * (rho_p * 2 * np.pi / 2.0 ** 32 - phase_step))))
    x = 2 * np.pi * abs(e_r) * ku / 2.0 ** 32
    return dict(d=dist, ppm=abs(eps) * 1e6, need=need, in_bound=in_bound, rate_err=rate_err, phase_err=phase_err, x=x,
                e_r=e_r, c=c, u_bits=max(abs((z0[0] << 13) + c * z1[1]),
                                         abs((z0[1] << 13) - c * z1[0])).bit_length() + 1)


# -----------------------------------------------------------------------------
# Sets and constants
# -----------------------------------------------------------------------------
def run_set(base, snrs=SNRS, drift_inside=True):
    cells = {}
    for cell_id, cell in enumerate(itertools.product(SIZES, SPACINGS, ANTENNAS, snrs,
                                                     DISTANCES)):
        n, dsp, num_ant, snr, dist = cell
        rng = np.random.default_rng([base, int(drift_inside), cell_id])
        cells[cell] = [seed(rng, n, dsp, num_ant, snr, dist, drift_inside)
                       for _ in range(TRIALS)]
    return cells


def taken(r, t):
    return r["in_bound"] and r["need"] <= t


def bad_share(seeds, t):
    return sum(taken(r, t) and r["rate_err"] > E_SEED for r in seeds) / len(seeds)


def calibrate(cells, pure_delay):
    thresholds = {}
    for dist in DISTANCES:
        mine = [s for c, s in cells.items() if c[4] == dist]
        t = 0
        while t < T_MAX and max(bad_share(s, t + 1) for s in mine) <= P_BAD:
            t += 1
        thresholds[dist] = t
    # the slope removal alone, without the interference of the drift
    clean = [r for s in pure_delay.values() for r in s]
    x_max = 0.0
    for step in range(1, int(round(X_CEIL / X_STEP)) + 1):
        x = step * X_STEP
        if max([r["phase_err"] for r in clean if r["x"] <= x] or [0.0]) > E_PHASE:
            break
        x_max = x
    return thresholds, x_max


def phase_limit(n, x_max):
    return math.floor(x_max * 2.0 ** 32 / (2 * math.pi * (13 * n // 32)))


def report(cells, pure_delay, thresholds, x_max):
    print("\nchecking set: share of seeds taken, and taken beyond E_SEED (worst cell), per SNR")
    print("SNR    d  taken   worst cell   beyond E_SEED  worst cell   worst taken error")
    for snr in SNRS:
        for dist in DISTANCES:
            group = {c: s for c, s in cells.items() if c[3] == snr and c[4] == dist}
            t = thresholds[dist]
            share = [sum(taken(r, t) for r in s) / len(s) for s in group.values()]
            bad = [bad_share(s, t) for s in group.values()]
            errs = [r["rate_err"] for s in group.values() for r in s if taken(r, t)]
            print(f"{str(snr):5s}  {dist}  {np.mean(share):5.3f}  {min(share):5.3f}"
                  f"        {np.mean(bad):5.3f}          {max(bad):5.3f}"
                  f"        {max(errs or [0.0]):.4f}")
    clean = [r for c, s in cells.items() if c[3] is None for r in s]
    for low, high in ((0, 50), (50, 200), (200, 400)):
        pick = [r for r in clean if low <= r["ppm"] < high]
        share = np.mean([taken(r, thresholds[r["d"]]) for r in pick])
        print(f"noiseless seeds at {low} to {high} ppm taken: {share:.3f} of {len(pick)}")
    used = [r for s in pure_delay.values() for r in s if r["x"] <= x_max]
    print(f"\npure-delay noiseless seeds with x <= x_max: {len(used)}, "
          f"largest common-phase rate error {max(r['phase_err'] for r in used):.4f} rad")
    limits = {n: phase_limit(n, x_max) for n in (256, 512, 1024, 2048, 4096)}
    worst_c = max(abs(r["c"]) for s in cells.values() for r in s
                  if abs(r["e_r"]) <= limits[256])
    print(f"largest |c| of a seed within E(N): {worst_c}")


def main():
    cells = run_set(CAL_SET)
    thresholds, x_max = calibrate(cells, run_set(CAL_SET, (None,), False))
    print(f"criteria: E_SEED {E_SEED} rad, P_BAD {P_BAD}, E_PHASE {E_PHASE} rad, "
          f"{TRIALS} seeds per cell, {len(cells)} cells")
    for dist, t in thresholds.items():
        print(f"T({dist}) = {t}  (t = {t / 2 ** T_FRAC:.4f}, "
              f"nominal rate error at the threshold {13 / 6 * t / 2 ** T_FRAC / dist:.4f} rad)")
    print(f"x_max = {x_max:.2f} rad")
    for n in (256, 512, 1024, 2048, 4096):
        print(f"E({n}) = {phase_limit(n, x_max)}")
    report(run_set(CHECK_SET), run_set(CHECK_SET, (None,), False), thresholds, x_max)


if __name__ == "__main__":
    main()
