# =============================================================================
# channel.py : multipath, noise, offsets and front-end strobes
# =============================================================================

from dataclasses import dataclass

import numpy as np

from .tx import INPUT_RMS, quantize

# -----------------------------------------------------------------------------
# Exponential power-delay profile
# -----------------------------------------------------------------------------
# Tap variances follow "Timing and Delay Spread Estimation Scheme in OFDM
# Systems", section II: sigma_k^2 = sigma_0^2 exp(-k Ts / Trms) with
# sigma_0^2 = 1 - exp(-Ts / Trms), each tap complex Gaussian. Here the taps sit
# at PATHS delays below a maximum, the first at zero, and the profile is scaled
# to unit total power so that the channel keeps the nominal input level.

PATHS = 15


@dataclass
class Multipath:
    delays: np.ndarray
    taps: np.ndarray

    @property
    def powers(self):
        return np.abs(self.taps) ** 2

    def impulse(self):
        h = np.zeros(int(self.delays.max()) + 1, dtype=complex)
        np.add.at(h, self.delays, self.taps)
        return h

    def response(self, n):
        """Channel frequency response in natural subcarrier order."""
        k = np.arange(-n // 2, n // 2)
        phase = np.exp(-2j * np.pi * np.outer(k, self.delays) / n)
        return phase @ self.taps

    def residual_delay(self, level):
        """Smallest delay d with the power at delays >= d below level."""
        total = self.powers.sum()
        for d in range(int(self.delays.max()) + 2):
            if self.powers[self.delays >= d].sum() < level * total:
                return d
        return int(self.delays.max()) + 1

    @property
    def max_delay(self):
        return int(self.delays.max())


def exponential_pdp(rng, max_delay, trms, paths=PATHS, spacing="random"):
    """One realization of the exponential profile, delays below max_delay."""
    if paths == 1 or max_delay <= 1:
        delays = np.zeros(1, dtype=np.int64)
    elif spacing == "uniform":
        delays = np.rint(np.linspace(0, max_delay - 1, paths)).astype(np.int64)
    else:
        rest = rng.choice(np.arange(1, max_delay), size=paths - 1, replace=False)
        delays = np.sort(np.concatenate([[0], rest])).astype(np.int64)
    variance = (1 - np.exp(-1.0 / trms)) * np.exp(-delays / trms)
    taps = (rng.normal(size=delays.size) + 1j * rng.normal(size=delays.size))
    taps *= np.sqrt(variance / 2)
    taps /= np.sqrt(np.sum(np.abs(taps) ** 2))
    return Multipath(delays, taps)


def flat():
    return Multipath(np.zeros(1, dtype=np.int64), np.ones(1, dtype=complex))


def two_path(rng, count):
    """A main path and one 6 dB to 10 dB weaker at 1 to 3 samples, per antenna."""
    out = []
    for _ in range(count):
        delay = int(rng.integers(1, 4))
        main = rng.uniform(0.7, 1.0) * np.exp(2j * np.pi * rng.uniform())
        echo = main * rng.uniform(0.3, 0.5) * np.exp(2j * np.pi * rng.uniform())
        out.append(Multipath(np.array([0, delay]), np.array([main, echo])))
    return out


# -----------------------------------------------------------------------------
# Sample-level impairments
# -----------------------------------------------------------------------------


def resample(x, drift, taps=64, beta=10.0):
    """Samples at transmit times n (1 + drift), Kaiser-windowed sinc.

    The used band reaches 0.41 cycles per sample, so the kernel is long and
    normalized to unit DC gain at every fraction.
    """
    half = taps // 2
    count = int(np.floor((x.size - half) / (1 + drift)))
    t = np.arange(count) * (1 + drift)
    base = np.floor(t).astype(np.int64)
    frac = t - base
    offsets = np.arange(-half + 1, half + 1)
    out = np.empty(count, dtype=complex)
    for first in range(0, count, 65536):
        rows = slice(first, min(first + 65536, count))
        index = np.clip(base[rows, None] + offsets[None, :], 0, x.size - 1)
        dist = offsets[None, :] - frac[rows, None]
        span = np.clip(dist / half, -1, 1)
        kernel = np.sinc(dist) * np.i0(beta * np.sqrt(1 - span * span))
        kernel /= kernel.sum(axis=1, keepdims=True)
        out[rows] = (x[index] * kernel).sum(axis=1)
    return out


@dataclass
class Link:
    """Per-antenna impairments between the transmitter and the front end."""

    paths: list
    snr_db: float = None
    cfo: float = 0.0
    drift: float = 0.0
    seed: int = 1

    def apply(self, samples):
        """Received float samples, one row per antenna.

        cfo is in cycles per sample (one subcarrier spacing is 1/N) and the
        SNR is the nominal data-symbol power over the noise power per antenna.
        """
        rng = np.random.default_rng(self.seed)
        rows = []
        for path in self.paths:
            y = np.convolve(samples, path.impulse())[: samples.size]
            if self.cfo:
                y = y * np.exp(2j * np.pi * self.cfo * np.arange(y.size))
            if self.drift:
                y = resample(y, self.drift)
            if self.snr_db is not None:
                sigma = np.sqrt(2 * INPUT_RMS ** 2 / 10 ** (self.snr_db / 10) / 2)
                y = y + sigma * (rng.normal(size=y.size) + 1j * rng.normal(size=y.size))
            rows.append(y)
        size = min(r.size for r in rows)
        return np.stack([r[:size] for r in rows])


def pad(samples, before=0, after=0):
    return np.concatenate([np.zeros(before, complex), samples, np.zeros(after, complex)])


# -----------------------------------------------------------------------------
# Front-end strobes
# -----------------------------------------------------------------------------


@dataclass
class Strobes:
    """Per-cycle front-end words: valid, I and Q per antenna."""

    valid: np.ndarray
    i: np.ndarray
    q: np.ndarray
    frames: np.ndarray

    @property
    def cycles(self):
        return self.valid.shape[0]


def strobe(rows, num_ant, skew=None, gap_prob=0.0, gap_every=0, seed=1):
    """Spread sample groups over four-cycle frames.

    rows holds one row per connected antenna (antennas num_ant - rows.shape[0]
    and above get no strobe). Group n lands in frame f(n), antenna a in cycle
    4 f(n) + skew[a]. A gap is a frame without a sample on any antenna, drawn
    with probability gap_prob or placed every gap_every frames.
    """
    rng = np.random.default_rng(seed)
    connected, groups = rows.shape
    skew = np.zeros(num_ant, dtype=np.int64) if skew is None else np.asarray(skew)
    step = np.ones(groups, dtype=np.int64)
    if gap_prob:
        step += rng.random(groups) < gap_prob
    if gap_every:
        step[gap_every::gap_every] += 1
    step[0] = 0
    frames = np.cumsum(step)
    cycles = 4 * (int(frames[-1]) + 2) if groups else 4
    valid = np.zeros((cycles, num_ant), dtype=bool)
    data_i = np.zeros((cycles, num_ant), dtype=np.int64)
    data_q = np.zeros((cycles, num_ant), dtype=np.int64)
    quant_i, quant_q = quantize(rows)
    for a in range(connected):
        cycle = 4 * frames + skew[a]
        valid[cycle, a] = True
        data_i[cycle, a] = quant_i[a]
        data_q[cycle, a] = quant_q[a]
    return Strobes(valid, data_i, data_q, frames)
