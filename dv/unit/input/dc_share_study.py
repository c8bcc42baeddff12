# =============================================================================
# dc_share_study.py : preamble runs rejected by the DC share
# =============================================================================
"""Float model of the search gear and of the search, with the share level of
1/8 and no other DC test. A preamble counts as rejected when the run that
holds the middle of its plateau has a group that carries DC, and as without
a run when no reportable run holds it."""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import dc_pulse_study as study  # noqa: E402

am = study.am
channel = study.channel

LEVEL = 1 / 8
SIGNAL_RMS = 3000.0         # rms of the model's signal per antenna
OFFSET = 0.04               # settled receiver offset, share of full scale
THRESHOLDS = (0.1353, 0.25, 0.5)
CFOS = (-0.9, -0.6, 0.0, 0.45, 0.9)
CARRIER_LEVELS = (-20.0, -15.0, -12.0, -9.0, -6.0)
ANTENNA_SETS = ((1, False), (2, False), (2, True), (4, False), (4, True))
STEP_SIZES = (0.25, 0.5, 1.0, 2.0, 4.0, 8.0, 16.0)
LEADS = np.arange(-0.5, 2.01, 0.25)
SEED = 98000


# -----------------------------------------------------------------------------
# Preamble runs
# -----------------------------------------------------------------------------
def preamble_shares(x, n, l, t0s):
    """Largest DC share of each preamble's run per threshold, NaN without a run.
    Group i is the one whose newer half window ends at sample i + N/2."""
    y = study.remove(x, n)
    half = n // 2
    cur, old = y[:, half:], y[:, :-half]
    window = study.window_sum
    p = window(np.sum(cur * np.conj(old), axis=0), half)
    r = np.maximum(window(np.sum(np.abs(cur) ** 2, axis=0), half),
                   window(np.sum(np.abs(old) ** 2, axis=0), half))
    dc = np.maximum(np.abs(window(np.sum(cur, axis=0), half)) ** 2,
                    np.abs(window(np.sum(old, axis=0), half)) ** 2)
    p[:half], r[:half] = 0, 0
    valid = r > 0
    safe = np.where(valid, r, 1.0)
    ratio = np.where(valid, np.abs(p) / safe, 0.0)
    share = np.where(valid, dc / (half * safe), 0.0)

    out = {}
    for ta in THRESHOLDS:
        above = (ratio >= ta) & valid
        edges = np.flatnonzero(np.diff(np.concatenate([[0], above.astype(int), [0]])))
        runs = [(start, end) for start, end in zip(edges[::2], edges[1::2])
                if study.PLATEAU <= end - start <= 2 * n]
        values = []
        for t0 in t0s:
            middle = t0 + half - 1 + l // 2
            hit = [share[start:end].max() for start, end in runs if start <= middle < end]
            values.append(hit[0] if hit else np.nan)
        out[ta] = values
    return out


class Tally:
    def __init__(self):
        self.shares = {ta: [] for ta in THRESHOLDS}

    def add(self, shares):
        for ta in THRESHOLDS:
            self.shares[ta] += shares[ta]

    def count(self):
        return len(self.shares[THRESHOLDS[0]])

    def without_run(self, ta):
        return int(np.sum(np.isnan(self.shares[ta])))

    def rejected(self, ta):
        return int(np.sum(np.nan_to_num(self.shares[ta]) >= LEVEL))

    def largest(self, ta):
        values = np.array(self.shares[ta])
        values = values[~np.isnan(values)]
        return values.max() if values.size else 0.0

    def columns(self):
        text = "".join(f"  {self.without_run(ta):4d} {self.rejected(ta):5d}" for ta in THRESHOLDS)
        return f"{self.count():5d}{text}   {self.largest(0.25):.3f}"


def header(label):
    tas = "".join(f"  Ta {ta:<7}" for ta in THRESHOLDS)
    print(f"   {label}  count{tas}   largest share")
    print(f"   {' ' * len(label)}       " + "  none share" * len(THRESHOLDS) + "   at Ta 0.25")


# -----------------------------------------------------------------------------
# Streams
# -----------------------------------------------------------------------------
def add_offsets(rng, x):
    x += (OFFSET * study.FULL_SCALE * np.exp(2j * np.pi * rng.random(x.shape[0])))[:, None]
    return x


def common_channel_stream(rng, n, l, antennas, snr, cfo):
    """Two frames after two data symbols, the same channel on every antenna:
    an exponential profile where L is 32 or more, one phase otherwise."""
    if l >= 32:
        paths = [channel.exponential_pdp(rng, l, l / 4).impulse()] * antennas
    else:
        paths = [np.array([np.exp(2j * np.pi * rng.random())])] * antennas
    out_i, out_q, t0s = am.make_stream(n, l, 3, 2, 2 * n, rng, snr, cfo, antennas,
                                       head=2, paths=paths, rms=SIGNAL_RMS)
    return add_offsets(rng, (out_i + 1j * out_q).T), t0s


def carrier_stream(rng, n, l, antennas, snr, cfo, level_db, common):
    """Flat channel per antenna, with a transmitter carrier at level_db below
    the signal while the burst lasts. The carrier leaves the transmitter at
    DC, so it arrives at the carrier offset through the antenna's channel."""
    phases = np.exp(2j * np.pi * rng.random(1 if common else antennas))
    phases = np.resize(phases, antennas)
    out_i, out_q, t0s = am.make_stream(n, l, 3, 2, 2 * n, rng, snr, cfo, antennas,
                                       head=2, paths=[np.array([g]) for g in phases],
                                       rms=SIGNAL_RMS)
    x = (out_i + 1j * out_q).T
    t = np.arange(x.shape[1])
    burst = (t >= 2 * n) & (t < t0s[-1] + 4 * (n + l))
    carrier = (SIGNAL_RMS * 10 ** (level_db / 20)
               * np.exp(2j * np.pi * (rng.random() + cfo * t / n)) * burst)
    x += phases[:, None] * carrier[None, :]
    return add_offsets(rng, x), t0s


def own_channel_stream(rng, n, l, antennas, snr, cfo):
    """Own phase per antenna, or own exponential channel where L is 32 or more."""
    paths = None
    if l >= 32:
        paths = [channel.exponential_pdp(rng, l, l / 4).impulse() for _ in range(antennas)]
    out_i, out_q, t0s = am.make_stream(n, l, 3, 2, 2 * n, rng, snr, cfo, antennas,
                                       head=2, paths=paths, rms=SIGNAL_RMS)
    return add_offsets(rng, (out_i + 1j * out_q).T), t0s


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def carrier_cases():
    print("1. Transmitter carrier at the carrier offset, flat channel, N 256, 1,024 and")
    print("   4,096, L 8 and N/4, 5, 10 and 30 dB, CFO -0.9 to 0.9, preambles without a")
    print("   run and rejected by the share")
    header("carrier   antennas  phase")
    rng = np.random.default_rng(SEED)
    for level in CARRIER_LEVELS:
        for antennas, common in ANTENNA_SETS:
            tally = Tally()
            for n in (256, 1024, 4096):
                for l in (8, n // 4):
                    for snr in (5, 10, 30):
                        for cfo in CFOS:
                            x, t0s = carrier_stream(rng, n, l, antennas, snr, cfo, level, common)
                            tally.add(preamble_shares(x, n, l, t0s))
            phase = "common" if common else "own"
            print(f"   {level:4.0f} dB  {antennas:8d}  {phase:<6}  {tally.columns()}")


def common_channel_cases():
    print("2. Same channel on every antenna, L 8 (flat), N/8 and N/4 (exponential")
    print("   profile, spread L/4), CFO -0.9 to 0.9, 24 draws, preambles without a run")
    print("   and rejected by the share")
    header("   N  antennas  SNR  ")
    rng = np.random.default_rng(SEED + 1)
    for n in (256, 512):
        for antennas in (1, 2, 3, 4):
            for snr in (5, 10, 30):
                tally = Tally()
                for _ in range(24):
                    for l in (8, n // 8, n // 4):
                        for cfo in CFOS:
                            x, t0s = common_channel_stream(rng, n, l, antennas, snr, cfo)
                            tally.add(preamble_shares(x, n, l, t0s))
                print(f"   {n:4d}  {antennas:8d}  {snr:2d} dB  {tally.columns()}")


def search_step_cases():
    print("3. DC step on antenna 0 while searching, lead of the step before the first")
    print("   prefix sample in FFT lengths, L N/8, CFO 0.3, Ta 0.25, 8 draws per lead")
    print("   from -0.5 to 2.0 N. Largest lead at which the preamble was rejected by the")
    print("   share / had no run (- for none), step in signal rms")
    print("   antennas      N  SNR  " + "".join(f"{size:>12g}" for size in STEP_SIZES))
    rng = np.random.default_rng(SEED + 2)
    for antennas in (1, 2):
        for n in (256, 1024):
            for snr in (5, 30):
                line = f"   {antennas:8d}  {n:5d} {snr:2d} dB"
                for size in STEP_SIZES:
                    reach = [None, None]
                    for lead in LEADS:
                        for _ in range(8):
                            x, t0s = own_channel_stream(rng, n, n // 8, antennas, snr, 0.3)
                            x[0, t0s[0] - int(lead * n):] += (size * SIGNAL_RMS
                                                              * np.exp(2j * np.pi * rng.random()))
                            value = preamble_shares(x, n, n // 8, t0s[:1])[0.25][0]
                            if value >= LEVEL:
                                reach[0] = lead
                            if np.isnan(value):
                                reach[1] = lead
                    text = "/".join("-" if v is None else f"{v:.2f}" for v in reach)
                    line += f"{text:>12}"
                print(line)


if __name__ == "__main__":
    carrier_cases()
    common_channel_cases()
    search_step_cases()
