# =============================================================================
# dc_gear_study.py : DC removal gears against acquisition and signal content
# =============================================================================
"""Figures behind the search gear and the gear-up schedule of the DC removal.

1. The lag-N/2 metric ceiling (1 - 2^-s)^(N/2) of a settling offset, and the
   runs that a 5 % offset step in noise leaves above the reset threshold.
2. The signal's own content held by the estimate of each gear, in units of
   the power of one used subcarrier, on OFDM symbols with a prefix of N/8.
3. That content after lock for one switch to the tracking gear and for the
   gear-up schedule, at the first demodulated preamble of K = 1, 2 and 16.
4. The noiseless coarse CFO error of the angle of P on the plateau through
   the search gear, against the same at the acquisition's input.
5. The error that the estimate leaves on the subcarrier next to DC, with a
   carrier offset, at a gear held long enough to settle.
6. The same error per demodulated frame from reset, for the gear-up counted
   from lock or from the end of the hold, and for the running mean of every
   sample since reset, which no time-domain estimate improves on much.

Model only, no simulator. The per-subcarrier figures depend on N only
through L/N, so they are computed at N 256.
"""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "acq"))
import acq_model as am  # noqa: E402
from vzmodel import tx  # noqa: E402

SEED = 80000
TA = 0.25
PLATEAU = 16
FULL_SCALE = 1 << 15
INPUT_RMS = 2896.0          # complex rms of the model's input level
SEARCH_GEAR = 6
TRACK_GEAR = 14
RUNS = 64
LOCK_RUNS = 512


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
def settle(x, gears):
    """Estimate d read with every sample, for a gear per sample (array)."""
    est = np.zeros(x.shape[0], complex)
    out = np.empty_like(x)
    for t in range(x.shape[1]):
        out[:, t] = est
        est += (x[:, t] - est) * 2.0 ** -gears[t]
    return out


def ofdm(rng, runs, n, length):
    """QPSK OFDM symbols on the used subcarriers with a prefix of N/8."""
    prefix = n // 8
    used = np.fft.ifftshift(tx.used_mask(n))
    count = length // (n + prefix) + 1
    spec = np.zeros((runs, count, n), complex)
    spec[:, :, used] = (rng.choice([-1.0, 1.0], (runs, count, used.sum()))
                        + 1j * rng.choice([-1.0, 1.0], (runs, count, used.sum())))
    body = np.fft.ifft(spec, axis=2)
    symbols = np.concatenate([body[:, :, -prefix:], body], axis=2).reshape(runs, -1)
    per_subcarrier = np.mean(np.abs(body) ** 2) / used.sum()
    return symbols[:, :length], per_subcarrier, used.sum()


def db(value):
    return 10.0 * np.log10(value)


# -----------------------------------------------------------------------------
# 1. Metric of a settling offset
# -----------------------------------------------------------------------------
def runs_above(metric):
    lengths, count = [], 0
    for above in metric >= TA:
        if above:
            count += 1
        elif count:
            lengths.append(count)
            count = 0
    return lengths


def step_runs(rng, gear, n, noise, antennas, trials=20):
    half = n // 2
    total = 6 * n
    shift = gear + int(np.log2(n)) - 8
    reported, peak = 0, 0.0
    for _ in range(trials):
        prod = np.zeros(total - half, complex)
        e_cur = np.zeros(total - half)
        e_half = np.zeros(total - half)
        for _ in range(antennas):
            offset = 0.05 * FULL_SCALE * np.exp(2j * np.pi * rng.random())
            x = offset + noise / np.sqrt(2) * (rng.standard_normal(total)
                                               + 1j * rng.standard_normal(total))
            y = x - settle(x[None, :], np.full(total, shift))[0]
            cur, old = y[half:], y[:-half]
            prod += cur * np.conj(old)
            e_cur += np.abs(cur) ** 2
            e_half += np.abs(old) ** 2
        window = np.ones(half)
        p = np.convolve(prod, window)[half - 1:prod.size]
        r = np.maximum(np.convolve(e_cur, window)[half - 1:prod.size],
                       np.convolve(e_half, window)[half - 1:prod.size])
        metric = np.abs(p) / r
        peak = max(peak, metric.max())
        reported += sum(1 for length in runs_above(metric) if PLATEAU <= length <= 2 * n)
    return peak, reported, trials


# -----------------------------------------------------------------------------
# 2. and 3. Content of the estimate
# -----------------------------------------------------------------------------
def equilibrium(rng, gear, n=256):
    tau = 2 ** gear
    length = 8 * tau + 64 * n
    x, p, _ = ofdm(rng, RUNS, n, length)
    d = settle(x, np.full(length, gear))
    return np.mean(np.abs(d[:, 8 * tau:]) ** 2) / p


def schedule(gear_up, n=256, lead=8, after=140):
    """Gear per sample: search gear before lock, then one switch or the gear-up."""
    gears = [np.full(lead * n, SEARCH_GEAR)]
    if gear_up:
        for gear in range(SEARCH_GEAR, TRACK_GEAR):
            gears.append(np.full(2 ** gear, gear))
    gears.append(np.full(after * n, TRACK_GEAR))
    return np.concatenate(gears)[: (lead + after) * n]


def plateau_cfo(rng, n, prefix, offsets=np.linspace(-0.9, 0.9, 13)):
    """Worst angle error of P over the plateau groups, gear 6 and no removal."""
    parts = []
    for _ in range(4):
        body = am.data_body(n, rng)
        parts.append(np.concatenate([body[-prefix:], body]))
    body = am.preamble_body(n)
    start = sum(part.size for part in parts)
    parts.append(np.concatenate([body[-prefix:], body]))
    for _ in range(2):
        body = am.data_body(n, rng)
        parts.append(np.concatenate([body[-prefix:], body]))
    x = np.concatenate(parts)
    x = x[None, :] * np.exp(2j * np.pi * offsets[:, None] * np.arange(x.size) / n)
    y = x - settle(x, np.full(x.size, SEARCH_GEAR + int(np.log2(n)) - 8))
    half = n // 2
    plateau = np.arange(start + n - 1, start + n + prefix)
    errors = []
    for signal in (y, x):
        prod = signal[:, half:] * np.conj(signal[:, :-half])
        total = np.concatenate([np.zeros((prod.shape[0], 1)), np.cumsum(prod, axis=1)], axis=1)
        # P of group t sums the products whose newer sample lies in (t - N/2, t]
        p = total[:, plateau - half + 1] - total[:, plateau - half + 1 - half]
        error = np.angle(p) / np.pi - offsets[:, None]
        errors.append(np.abs(error).max())
    return errors[0], errors[1]


def main():
    rng = np.random.default_rng(SEED)

    print("1. Ceiling of a settling offset, (1 - 2^-s)^(N/2)")
    for gear in (5, 6, 7, 8, TRACK_GEAR):
        values = [(1 - 2.0 ** -(gear + k)) ** (128 << k) for k in range(5)]
        print(f"   gear {gear:2d}: " + ", ".join(f"N {256 << k} {v:.3f}"
                                                 for k, v in enumerate(values)))
    print("   5 % step in noise, Ta 0.25, plateau 16: peak metric, reported runs")
    for gear in (6, 7, 8):
        for n in (256, 1024):
            for noise in (92.0, 916.0):
                for antennas in (1, 2):
                    peak, reported, trials = step_runs(rng, gear, n, noise, antennas)
                    print(f"   gear {gear} N {n:5d} noise {noise:4.0f} LSB rms, "
                          f"{antennas} antennas: peak {peak:.3f}, "
                          f"{reported} runs in {trials} steps")

    print("2. Signal content of the estimate, units of one subcarrier's power")
    for gear in (5, 6, 7, 8, 10, 12, TRACK_GEAR):
        content = equilibrium(rng, gear)
        share = [np.sqrt(content / (13 * (256 << k) // 16)) for k in (0, 4)]
        print(f"   gear {gear:2d}: {content:.4f} ({db(content):+.1f} dB), "
              f"{100 * share[0]:.2f} % of rms at N 256, {100 * share[1]:.2f} % at N 4,096")

    print("3. Content after lock, dB of one subcarrier's power (N 256, L 32)")
    n, lead = 256, 8
    length = (lead + 140) * n
    x, p, _ = ofdm(rng, LOCK_RUNS, n, length)
    curves = {}
    for label, gear_up in (("one switch", False), ("gear-up", True)):
        d = settle(x, schedule(gear_up, n, lead))
        curves[label] = np.mean(np.abs(d) ** 2, axis=0) / p
    # Lock comes about 11N/8 + L after the preamble start. The frame after the
    # lock frame is demodulated, except with K 1, where the next one is.
    lock = 11 * n // 8 + n // 8
    points = {"K 1 preamble": 4 * (n + n // 8) - lock,
              "K 2 preamble": 3 * (n + n // 8) - lock,
              "K 16 preamble": 17 * (n + n // 8) - lock,
              "16 N": 16 * n, "32 N": 32 * n, "64 N": 64 * n, "128 N": 128 * n}
    for name, after in points.items():
        index = lead * n + after
        span = slice(index - n // 4, index + n // 4)
        text = ", ".join(f"{label} {db(np.mean(curve[span])):+.1f}"
                         for label, curve in curves.items())
        print(f"   {name} ({after / n:.2f} N after lock): {text}")

    print("4. Noiseless coarse CFO error on the plateau, subcarriers (worst group)")
    for n in (256, 512, 1024, 4096):
        worst_gear, worst_taps = 0.0, 0.0
        for prefix in (8, n // 8, n // 4):
            for _ in range(4):
                err_gear, err_taps = plateau_cfo(rng, n, prefix)
                worst_gear = max(worst_gear, err_gear)
                worst_taps = max(worst_taps, err_taps)
        print(f"   N {n:5d}: through gear 6 {worst_gear:.5f}, at the taps {worst_taps:.5f}")

    print("5. Error on subcarrier -1 at a settled gear, 16-QAM, N 256, L 32, dB")
    for gear in (10, 12, TRACK_GEAR):
        for offset in (0.0, 0.3, 0.6, 0.75, 0.9):
            mean, worst = next_to_dc(rng, gear, offset)
            print(f"   gear {gear:2d} offset {offset:.2f}: mean {db(mean):+.1f}, "
                  f"largest {db(worst):+.1f}")

    print("6. Largest error on subcarrier -1 per demodulated frame from reset, dB")
    for k in (1, 6):
        for offset in (0.6, 0.9):
            for label, errors in after_reset(rng, k, offset).items():
                text = " ".join(f"{db(value):+.1f}" for value in errors[:6])
                print(f"   K {k} offset {offset:.1f} {label:12s}: {text}")


def next_to_dc(rng, gear, offset, n=256, prefix=32, symbols=None):
    """Mean and largest error power on subcarrier -1, units of the mean power
    of a 16-QAM point. A wrong decision needs about -10 dB."""
    symbols = symbols or 10 * (2 ** gear) // (n + prefix) + 40
    settled = 8 * 2 ** gear // (n + prefix)
    used = np.fft.ifftshift(tx.used_mask(n))
    spec = np.zeros((symbols, n), complex)
    spec[:, used] = (rng.choice([-3.0, -1.0, 1.0, 3.0], (symbols, used.sum()))
                     + 1j * rng.choice([-3.0, -1.0, 1.0, 3.0], (symbols, used.sum())))
    body = np.fft.ifft(spec, axis=1)
    x = np.concatenate([body[:, -prefix:], body], axis=1).reshape(1, -1)
    x = x * np.exp(2j * np.pi * offset * np.arange(x.size) / n)
    d = settle(x, np.full(x.size, gear))[0]
    errors = []
    for m in range(settled, symbols):
        start = m * (n + prefix) + prefix
        turn = np.exp(-2j * np.pi * offset * np.arange(start, start + n) / n)
        errors.append(np.abs(np.fft.fft(d[start:start + n] * turn)[-1]) ** 2 / 10.0)
    return np.mean(errors), np.max(errors)


def after_reset(rng, k, offset, n=256, prefix=32, runs=8):
    """Largest error on subcarrier -1 per demodulated frame, as next_to_dc."""
    symbol = n + prefix
    frames = 8 if k > 1 else 14
    lead = 2 * n + 64
    lock = lead + 11 * n // 8 + prefix
    used = np.fft.ifftshift(tx.used_mask(n))
    worst = {"from lock": 0, "from hold": 0, "running mean": 0}

    def gears(start, length):
        out, t = np.full(length, float(SEARCH_GEAR)), start
        for gear in range(SEARCH_GEAR, TRACK_GEAR):
            out[max(t, lock):max(t + 2 ** gear, lock)] = gear
            t += 2 ** gear
        out[max(t, lock):] = TRACK_GEAR
        out[:lock] = SEARCH_GEAR
        return out

    for _ in range(runs):
        count = frames * (k + 1)
        spec = np.zeros((count, n), complex)
        spec[:, used] = (rng.choice([-3.0, -1.0, 1.0, 3.0], (count, used.sum()))
                         + 1j * rng.choice([-3.0, -1.0, 1.0, 3.0], (count, used.sum())))
        body = np.fft.ifft(spec, axis=1)
        x = np.concatenate([np.zeros(lead, complex),
                            np.concatenate([body[:, -prefix:], body], axis=1).ravel()])
        x = (x * np.exp(2j * np.pi * offset * np.arange(x.size) / n))[None, :]
        total = np.cumsum(x[0])
        estimates = {"from lock": settle(x, gears(lock, x.size))[0],
                     "from hold": settle(x, gears(2 * n, x.size))[0],
                     "running mean": np.concatenate([[0], total[:-1] / np.arange(1, x.size)])}
        for label, d in estimates.items():
            errors = []
            for frame in range(1 if k > 1 else 2, frames):
                largest = 0.0
                for m in range(frame * (k + 1) + 1, (frame + 1) * (k + 1)):
                    start = lead + m * symbol + prefix
                    turn = np.exp(-2j * np.pi * offset * np.arange(start, start + n) / n)
                    largest = max(largest, np.abs(np.fft.fft(d[start:start + n] * turn)[-1]) ** 2)
                errors.append(largest / 10.0)
            worst[label] = np.maximum(worst[label], np.array(errors))
    return worst


if __name__ == "__main__":
    main()
