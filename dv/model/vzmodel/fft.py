# =============================================================================
# fft.py : bit-exact model of the block floating-point FFT
# =============================================================================
"""Bit-exact model of vz_fft, written from the FFT section of the
specification. Every symbol is independent of its neighbours, so the model
works symbol by symbol on whole arrays.

Values are kept as integer NumPy arrays of real and imaginary parts. The
input of fft_symbol() is a complex array of shape (antennas, N) holding 16-bit
integer samples; the result holds 16-bit mantissas in natural subcarrier
order from -N/2 to N/2-1, the block exponent and the saturation flag.
output_descriptor() gives the descriptor that leaves with the symbol.
"""

import math

import numpy as np

from . import layout

# -----------------------------------------------------------------------------
# Formats
# -----------------------------------------------------------------------------
DATA_W = 18                      # internal component width
DATA_MAX = 2 ** (DATA_W - 1) - 1
DATA_MIN = -2 ** (DATA_W - 1)
IN_SHIFT = 2                     # input LSB weight inside the datapath
TW_FRAC = 16                     # twiddle fraction bits (1.0 = 65536)
TW_LOG2 = 12                     # twiddle table resolution, W_4096
TW_OCTANT = 2 ** (TW_LOG2 - 3)   # 512
MANT_W = 16
MANT_MAX = 2 ** (MANT_W - 1) - 1
LOG2_NMIN = 8
TWIDDLE_DELAYS_LOG2 = (10, 8, 6, 4, 2)

# Descriptor fields that the FFT writes
DESC_FLAG_LSB, _ = layout.DESC_FIELDS["flags"]
DESC_BEXP_LSB, DESC_BEXP_W = layout.DESC_FIELDS["bexp"]
FLAG_FFT_SAT = layout.FLAG_FFT_SAT
FLAG_ABORT = layout.FLAG_ABORT


def twiddle_octant():
    """cos and sin of 2*pi*r/4096 for r = 0..512, rounded to 2^-16."""
    cos_tab = []
    sin_tab = []
    for r in range(TW_OCTANT + 1):
        angle = 2.0 * math.pi * r / 2 ** TW_LOG2
        cos_tab.append(int(math.floor(math.cos(angle) * 2 ** TW_FRAC + 0.5)))
        sin_tab.append(int(math.floor(math.sin(angle) * 2 ** TW_FRAC + 0.5)))
    return np.array(cos_tab, dtype=np.int64), np.array(sin_tab, dtype=np.int64)


_COS, _SIN = twiddle_octant()


def twiddle(e):
    """Twiddle W_4096^e = cos(t) - j sin(t), t = 2*pi*e/4096, as (re, im)."""
    e = np.asarray(e, dtype=np.int64) & (2 ** TW_LOG2 - 1)
    quad = e >> (TW_LOG2 - 2)
    r = e & (2 ** (TW_LOG2 - 2) - 1)
    swap = r > TW_OCTANT
    rf = np.where(swap, 2 ** (TW_LOG2 - 2) - r, r)
    cphi = np.where(swap, _SIN[rf], _COS[rf])
    sphi = np.where(swap, _COS[rf], _SIN[rf])
    cos_t = np.select([quad == 0, quad == 1, quad == 2], [cphi, -sphi, -cphi], sphi)
    sin_t = np.select([quad == 0, quad == 1, quad == 2], [sphi, cphi, -sphi], -cphi)
    return cos_t, -sin_t


def _saturate(value):
    sat = np.any((value > DATA_MAX) | (value < DATA_MIN))
    return np.clip(value, DATA_MIN, DATA_MAX), bool(sat)


def twiddle_exponent(pos, d):
    """Exponent over W_4096 of the multiplier after the stage of delay 2^d."""
    pos = np.asarray(pos, dtype=np.int64)
    m = pos & (2 ** d - 1)
    quarter = (pos >> d) & 3
    factor = np.array([0, 2, 1, 3], dtype=np.int64)[quarter]
    return (m * factor) << (TW_LOG2 - 2 - d)


def bitrev(values, bits):
    values = np.asarray(values, dtype=np.int64)
    out = np.zeros_like(values)
    for b in range(bits):
        out |= ((values >> b) & 1) << (bits - 1 - b)
    return out


def core(x, n):
    """Pipeline result before normalization.

    Returns (re, im, sat) with re and im of shape (antennas, N) in pipeline
    output order (position i holds bin bitrev(i))."""
    x = np.atleast_2d(np.asarray(x))
    ants, size = x.shape
    assert size == 2 ** n
    re = np.real(x).astype(np.int64) << IN_SHIFT
    im = np.imag(x).astype(np.int64) << IN_SHIFT
    sat = False
    pos = np.arange(size, dtype=np.int64)
    for d in range(n - 1, -1, -1):
        half = 2 ** d
        shape = (ants, size // (2 * half), 2, half)
        re4 = re.reshape(shape)
        im4 = im.reshape(shape)
        ar, ai = re4[:, :, 0, :], im4[:, :, 0, :]
        br, bi = re4[:, :, 1, :], im4[:, :, 1, :]
        # -j on the second input in the upper half of a radix-2^2 block
        if d % 2 == 0:
            upper = ((np.arange(size // (2 * half)) & 1) == 1)[None, :, None]
            br, bi = np.where(upper, bi, br), np.where(upper, -br, bi)
        sr, s1 = _saturate((ar + br + 1) >> 1)
        si, s2 = _saturate((ai + bi + 1) >> 1)
        dr, s3 = _saturate((ar - br + 1) >> 1)
        di, s4 = _saturate((ai - bi + 1) >> 1)
        sat |= s1 or s2 or s3 or s4
        re = np.stack([sr, dr], axis=2).reshape(ants, size)
        im = np.stack([si, di], axis=2).reshape(ants, size)
        if d in TWIDDLE_DELAYS_LOG2:
            wr, wi = twiddle(twiddle_exponent(pos, d))
            pr = re * wr - im * wi
            pi = re * wi + im * wr
            re, s5 = _saturate((pr + 2 ** (TW_FRAC - 1)) >> TW_FRAC)
            im, s6 = _saturate((pi + 2 ** (TW_FRAC - 1)) >> TW_FRAC)
            sat |= s5 or s6
    return re, im, sat


def bitlength_max(re, im):
    """Bit length of the OR of all one's-complement magnitudes."""
    mag = np.concatenate([np.ravel(re), np.ravel(im)])
    mag = np.where(mag < 0, ~mag, mag)
    acc = int(np.bitwise_or.reduce(mag)) if mag.size else 0
    return acc.bit_length()


def normalize(re, im, n):
    """Block floating point: returns (mant_re, mant_im, bexp)."""
    b = bitlength_max(re, im)
    shift = MANT_W - 1 - b
    if shift >= 0:
        mr = re << shift
        mi = im << shift
    else:
        rnd = 1 << (-shift - 1)
        mr = np.minimum((re + rnd) >> -shift, MANT_MAX)
        mi = np.minimum((im + rnd) >> -shift, MANT_MAX)
    bexp = n + b - (MANT_W - 1) - IN_SHIFT
    return mr, mi, bexp


def fft_symbol(x, n=None):
    """One symbol through the FFT.

    x: complex array (antennas, N) of 16-bit integer samples.
    Returns dict(mant=complex int array (antennas, N) in order -N/2..N/2-1,
    bexp=int, sat=bool, value=complex float array mant * 2^bexp)."""
    x = np.atleast_2d(np.asarray(x))
    size = x.shape[1]
    if n is None:
        n = size.bit_length() - 1
    re, im, sat = core(x, n)
    order = bitrev(np.arange(size), n)        # bin held at each position
    bins_re = np.empty_like(re)
    bins_im = np.empty_like(im)
    bins_re[:, order] = re
    bins_im[:, order] = im
    nat = (np.arange(size) + size // 2) % size  # output j carries bin nat[j]
    mr, mi, bexp = normalize(bins_re[:, nat], bins_im[:, nat], n)
    mant = mr + 1j * mi
    return {
        "mant": mant,
        "bexp": bexp,
        "sat": sat,
        "value": mant * 2.0 ** bexp,
    }


def output_descriptor(descs, bexp, sat):
    """Descriptor presented with fft_sos.

    descs: win_desc on every valid push of the window, the win_sos one first.
    The result is the win_sos descriptor with the block exponent filled in,
    FLAG_FFT_SAT ORed with the symbol's saturation and FLAG_ABORT ORed over
    every push, because window control may set the abort flag after win_sos."""
    descs = [int(d) for d in descs]
    abort = 0
    for d in descs:
        abort |= (d >> (DESC_FLAG_LSB + FLAG_ABORT)) & 1
    bexp_mask = (2 ** DESC_BEXP_W - 1) << DESC_BEXP_LSB
    desc = descs[0] & ~bexp_mask
    desc |= (int(bexp) & (2 ** DESC_BEXP_W - 1)) << DESC_BEXP_LSB
    desc |= abort << (DESC_FLAG_LSB + FLAG_ABORT)
    if sat:
        desc |= 1 << (DESC_FLAG_LSB + FLAG_FFT_SAT)
    return desc


def active_twiddles(n):
    """Number of multipliers that rotate for log2 size n."""
    return sum(1 for d in TWIDDLE_DELAYS_LOG2 if d < n)


def error_bound(n, bexp):
    """Bound on |X_fft - X| for every item of a symbol without saturation.

    X is the exact DFT sum of the 16-bit input samples. The first term covers
    rounding in the pipeline, the second the normalization, which rounds only
    when bexp >= n - 1."""
    pipeline = n * math.sqrt(0.5) + active_twiddles(n) * (math.sqrt(0.5) + 2.0)
    norm = 2.0 ** bexp if bexp >= n - 1 else 0.0
    return pipeline * 2.0 ** (n - IN_SHIFT) + norm


def reference(x):
    """Float DFT of the same samples in natural order -N/2..N/2-1."""
    x = np.atleast_2d(np.asarray(x)).astype(np.complex128)
    return np.fft.fftshift(np.fft.fft(x, axis=1), axes=1)
