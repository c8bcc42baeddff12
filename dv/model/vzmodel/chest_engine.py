# =============================================================================
# chest_engine.py : bit-exact model of the estimator's transform engine
# =============================================================================

import math

import numpy as np

from .fft import (DATA_MAX, DATA_MIN, IN_SHIFT, TW_FRAC, TWIDDLE_DELAYS_LOG2, bitlength_max,
                  bitrev, twiddle, twiddle_exponent)

LOG2_MMIN = 5

# pipeline constant P(m) of the latency, per NUM_ANT
PIPELINE = {4: {5: 35, 6: 39, 7: 47, 8: 51, 9: 63, 10: 67, 11: 75},
            2: {5: 34, 6: 36, 7: 48, 8: 50, 9: 62, 10: 64}}


def keep_below(m, fixed):
    """Stages with d below this keep, the others halve."""
    return m // 2 if fixed else 0


def halvings(m, fixed):
    return m - keep_below(m, fixed)


def _clamp(value):
    return np.clip(value, DATA_MIN, DATA_MAX), (value > DATA_MAX) | (value < DATA_MIN)


# -----------------------------------------------------------------------------
# One pass
# -----------------------------------------------------------------------------


def transform(x, m, inverse=False, fixed=False):
    """One pass over complex 16-bit inputs (antennas, M) in natural order.

    Returns a dict with re, im (18-bit) and sat per item in output position
    order (position q holds bin or tap bitrev(q)), the peak bit length b and
    the count of flagged items.
    """
    x = np.atleast_2d(np.asarray(x))
    ants, size = x.shape
    assert size == 1 << m
    re = np.real(x).astype(np.int64) << IN_SHIFT
    im = np.imag(x).astype(np.int64) << IN_SHIFT
    if inverse:
        re, im = im, re
    sat = np.zeros((ants, size), dtype=bool)
    pos = np.arange(size, dtype=np.int64)
    keep = keep_below(m, fixed)
    for d in range(m - 1, -1, -1):
        half = 1 << d
        shape = (ants, size // (2 * half), 2, half)
        re4, im4, sat4 = re.reshape(shape), im.reshape(shape), sat.reshape(shape)
        ar, ai = re4[:, :, 0, :], im4[:, :, 0, :]
        br, bi = re4[:, :, 1, :], im4[:, :, 1, :]
        flag = sat4[:, :, 0, :] | sat4[:, :, 1, :]

        # -j on the second input in the upper half of a radix-2^2 block
        if d % 2 == 0:
            upper = ((np.arange(size // (2 * half)) & 1) == 1)[None, :, None]
            br, bi = np.where(upper, bi, br), np.where(upper, -br, bi)

        parts = [ar + br, ai + bi, ar - br, ai - bi]
        if d >= keep:
            parts = [(p + 1) >> 1 for p in parts]
        (sr, c1), (si, c2), (dr, c3), (di, c4) = [_clamp(p) for p in parts]
        re = np.stack([sr, dr], axis=2).reshape(ants, size)
        im = np.stack([si, di], axis=2).reshape(ants, size)
        sat = np.stack([flag | c1 | c2, flag | c3 | c4], axis=2).reshape(ants, size)

        if d in TWIDDLE_DELAYS_LOG2:
            wr, wi = twiddle(twiddle_exponent(pos, d))
            rnd = 1 << (TW_FRAC - 1)
            pr = (re * wr - im * wi + rnd) >> TW_FRAC
            pi = (re * wi + im * wr + rnd) >> TW_FRAC
            (re, c5), (im, c6) = _clamp(pr), _clamp(pi)
            sat = sat | c5 | c6

    if inverse:
        re, im = im, re
    return {"re": re, "im": im, "sat": sat, "b": bitlength_max(re, im),
            "sat_count": int(sat.sum())}


def natural(values, m):
    """Values of output positions put back at their bin or tap index."""
    out = np.empty_like(values)
    out[..., bitrev(np.arange(1 << m), m)] = values
    return out


# -----------------------------------------------------------------------------
# Reference and bound
# -----------------------------------------------------------------------------


def reference(x, m, inverse=False, fixed=False):
    """Double-precision result in output position order."""
    x = np.atleast_2d(np.asarray(x)).astype(np.complex128)
    size = 1 << m
    spectrum = size * np.fft.ifft(x, axis=1) if inverse else np.fft.fft(x, axis=1)
    scaled = spectrum * 4.0 * 2.0 ** -halvings(m, fixed)
    return scaled[:, bitrev(np.arange(size), m)]


def error_bound(m, fixed=False):
    """Bound on |v - V| in output LSBs for a pass without saturation."""
    keep = keep_below(m, fixed)
    bound = 0.0
    for d in range(m - 1, -1, -1):
        bound = bound + 1 / math.sqrt(2) if d >= keep else 2 * bound
        if d in TWIDDLE_DELAYS_LOG2:
            # the rounded twiddles have a gain of up to 1 + 2^-16
            bound = bound * (1 + 2.0 ** -16) + 1 / math.sqrt(2) + 2
    return bound


def safe_input(m, fixed=False):
    """Largest input magnitude for which no saturation can occur."""
    keep = keep_below(m, fixed)
    return int((DATA_MAX - error_bound(m, fixed)) / (4 * 2.0 ** keep))
