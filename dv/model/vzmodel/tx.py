# =============================================================================
# tx.py : frame format and transmitter model
# =============================================================================

from dataclasses import dataclass, field, replace

import numpy as np

# -----------------------------------------------------------------------------
# Configuration set
# -----------------------------------------------------------------------------
N_VALUES = (256, 512, 1024, 2048, 4096)
B_VALUES = (8, 16, 32)
D_VALUES = (6, 12, 24)
BITS_VALUES = (2, 4, 6, 8, 10)

# Nominal RMS of one input component over data symbols, in LSBs. The
# specification does not state an input level yet, so this value is assumed.
INPUT_RMS = 2.0 ** 11
SAMPLE_MAX = 2 ** 15 - 1


@dataclass(frozen=True)
class Config:
    """One configuration set (N, L, B, D, bits per subcarrier, K)."""

    n: int = 1024
    l: int = 256
    b: int = 16
    d: int = 12
    bits: int = 4
    k: int = 16

    @property
    def n_code(self):
        return int(np.log2(self.n)) - 8

    @property
    def l_code(self):
        return self.l // 8

    @property
    def b_code(self):
        return B_VALUES.index(self.b)

    @property
    def d_code(self):
        return D_VALUES.index(self.d)

    @property
    def m_code(self):
        return self.bits // 2 - 1

    @property
    def symbol_len(self):
        return self.n + self.l

    @property
    def frame_len(self):
        return (self.k + 1) * (self.n + self.l)

    @property
    def ku(self):
        return 13 * self.n // 32

    def is_legal(self, nmax=4096):
        return (self.n in N_VALUES and self.n <= nmax
                and self.b in B_VALUES and self.d in D_VALUES
                and self.bits in BITS_VALUES and 1 <= self.k <= 255
                and self.l % 8 == 0 and self.b <= self.l <= self.n // 4)

    def codes(self):
        """Codes in the order of the cfg bus fields."""
        return dict(n=self.n_code, l=self.l_code, b=self.b_code,
                    d=self.d_code, m=self.m_code, k=self.k)

    @classmethod
    def from_codes(cls, n, l, b, d, m, k):
        return cls(n=256 << n, l=8 * l, b=B_VALUES[b], d=D_VALUES[d],
                   bits=2 * (m + 1), k=k)

    def with_changes(self, **changes):
        return replace(self, **changes)


DEFAULT = Config()

# -----------------------------------------------------------------------------
# Subcarrier sets
# -----------------------------------------------------------------------------


def subcarriers(n):
    """Subcarrier indices in natural order, -N/2 to N/2-1."""
    return np.arange(-n // 2, n // 2)


def used_mask(n):
    k = subcarriers(n)
    ku = 13 * n // 32
    return (np.abs(k) >= 1) & (np.abs(k) <= ku)


def reference_sequence(n):
    """c(m) for m = 0 .. N-1 from the 11-bit LFSR x^11 + x^9 + 1."""
    state = 0x7FF
    out = np.zeros(n, dtype=np.int8)
    for m in range(n):
        f = ((state >> 10) ^ (state >> 8)) & 1
        out[m] = f
        state = ((state << 1) | f) & 0x7FF
    return out


_REF_CACHE = {}


def reference_values(n):
    """p(k) = 1 - 2 c(k + N/2) in natural subcarrier order."""
    if n not in _REF_CACHE:
        _REF_CACHE[n] = 1 - 2 * reference_sequence(n).astype(np.int64)
    return _REF_CACHE[n]


def preamble_mask(n):
    k = subcarriers(n)
    return used_mask(n) & (k % 2 == 0)


def pilot_offset(cfg, symbol):
    """Pilot offset o of data symbol j (1 .. K)."""
    return ((symbol - 1) % 3) * cfg.d // 3


def pilot_mask(cfg, symbol):
    k = subcarriers(cfg.n)
    return used_mask(cfg.n) & (np.mod(k - pilot_offset(cfg, symbol), cfg.d) == 0)


def data_mask(cfg, symbol):
    return used_mask(cfg.n) & ~pilot_mask(cfg, symbol)


def data_subcarriers(cfg, symbol):
    return subcarriers(cfg.n)[data_mask(cfg, symbol)]


def data_count(cfg, symbol):
    return int(np.count_nonzero(data_mask(cfg, symbol)))


# -----------------------------------------------------------------------------
# Gray-mapped square QAM
# -----------------------------------------------------------------------------


def gray_inverse(u):
    u = np.asarray(u, dtype=np.int64)
    j = u.copy()
    shift = u >> 1
    while np.any(shift):
        j ^= shift
        shift >>= 1
    return j


def pam_scale(bits):
    levels = 1 << (bits // 2)
    return np.sqrt(3.0 / (2.0 * (levels * levels - 1)))


def pam_levels(bits):
    """Level of every axis code u (bit pattern, first bit most significant)."""
    levels = 1 << (bits // 2)
    u = np.arange(levels)
    return (2 * gray_inverse(u) - (levels - 1)) * pam_scale(bits)


def bits_to_axis(bit_rows):
    """Axis code from rows of m/2 bits, first bit most significant."""
    half = bit_rows.shape[-1]
    weights = 1 << np.arange(half - 1, -1, -1)
    return (bit_rows.astype(np.int64) * weights).sum(axis=-1)


def qam_map(bits, m):
    """Map a flat bit array (length multiple of m) to unit-power points."""
    rows = np.asarray(bits, dtype=np.int64).reshape(-1, m)
    table = pam_levels(m)
    in_phase = table[bits_to_axis(rows[:, : m // 2])]
    quadrature = table[bits_to_axis(rows[:, m // 2:])]
    return in_phase + 1j * quadrature


def constellation(m):
    """Every point with its bit pattern, as (points, bits[count, m])."""
    half = m // 2
    codes = np.arange(1 << m)
    bit_rows = (codes[:, None] >> np.arange(m - 1, -1, -1)) & 1
    return qam_map(bit_rows.reshape(-1), m), bit_rows


# -----------------------------------------------------------------------------
# Symbols and frames
# -----------------------------------------------------------------------------


@dataclass
class TxSymbol:
    """One transmitted symbol and where it sits in the sample stream."""

    frame: int
    index: int
    cfg: Config
    start: int
    freq: np.ndarray
    bits: np.ndarray = field(default_factory=lambda: np.zeros(0, np.int8))
    points: np.ndarray = field(default_factory=lambda: np.zeros(0, complex))

    @property
    def body_start(self):
        return self.start + self.cfg.l

    @property
    def end(self):
        return self.start + self.cfg.symbol_len

    @property
    def is_preamble(self):
        return self.index == 0


def preamble_freq(n):
    freq = np.zeros(n, dtype=complex)
    mask = preamble_mask(n)
    freq[mask] = reference_values(n)[mask]
    return freq


def data_freq(cfg, symbol, bits):
    freq = np.zeros(cfg.n, dtype=complex)
    pilots = pilot_mask(cfg, symbol)
    freq[pilots] = reference_values(cfg.n)[pilots]
    points = qam_map(bits, cfg.bits)
    freq[data_mask(cfg, symbol)] = points
    return freq, points


def time_scale(n):
    """Gain from a unit-power subcarrier grid to the nominal input RMS."""
    used = 2 * (13 * n // 32)
    return INPUT_RMS / np.sqrt(used / (2.0 * n * n))


def modulate(freq, l):
    """Body by inverse DFT of the natural-order grid, with its prefix."""
    n = freq.size
    body = np.fft.ifft(np.fft.ifftshift(freq)) * time_scale(n)
    return np.concatenate([body[n - l:], body])


class Transmitter:
    """Frames of a preamble and K data symbols, one configuration per frame."""

    def __init__(self, seed=1):
        self.rng = np.random.default_rng(seed)

    def frames(self, configs, start=0):
        """Samples (complex, unquantized) and symbols for a list of configs."""
        pieces = []
        symbols = []
        time = start
        for frame, cfg in enumerate(configs):
            freq = preamble_freq(cfg.n)
            symbols.append(TxSymbol(frame, 0, cfg, time, freq))
            piece = modulate(freq, cfg.l)
            pieces.append(piece)
            time += piece.size
            for j in range(1, cfg.k + 1):
                count = data_count(cfg, j) * cfg.bits
                bits = self.rng.integers(0, 2, count, dtype=np.int8)
                freq, points = data_freq(cfg, j, bits)
                symbols.append(TxSymbol(frame, j, cfg, time, freq, bits, points))
                piece = modulate(freq, cfg.l)
                pieces.append(piece)
                time += piece.size
        samples = np.concatenate(pieces) if pieces else np.zeros(0, complex)
        return samples, symbols


def quantize(samples):
    """Round to the 16-bit input format, saturating."""
    i = np.clip(np.rint(samples.real), -SAMPLE_MAX - 1, SAMPLE_MAX)
    q = np.clip(np.rint(samples.imag), -SAMPLE_MAX - 1, SAMPLE_MAX)
    return i.astype(np.int64), q.astype(np.int64)
