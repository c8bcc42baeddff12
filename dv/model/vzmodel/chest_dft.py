# =============================================================================
# chest_dft.py : bit-exact model of the DFT-domain estimate sets
# =============================================================================

import numpy as np

from . import chest_engine as engine
from .chest import sincos
from .fft import bitrev

M32 = (1 << 32) - 1
DC_WEIGHTS = (-10923, 43691, 43691, -10923)
E_SET_W = 6


def _sat16(value):
    return np.clip(value, -32768, 32767)


def rot(wi, wq, theta, db=0):
    """Aligned value of the estimator: rotation by a 32-bit phase, shift by db."""
    theta = np.asarray(theta, dtype=np.int64) & M32
    c, s = sincos(((theta + (1 << 21)) >> 22) & 1023)
    sh = 16 - np.asarray(db, dtype=np.int64)
    re = wi * c - wq * s
    im = wi * s + wq * c
    return _sat16((re + (1 << (sh - 1))) >> sh), _sat16((im + (1 << (sh - 1))) >> sh)


def signed32(value):
    value &= M32
    return value - (1 << 32) if value >> 31 else value


# -----------------------------------------------------------------------------
# Grid indices
# -----------------------------------------------------------------------------


def grid_points(size):
    """Indices of the used grid points and their grid point over G."""
    high = 13 * size // 32
    index = np.concatenate([np.arange(1, high + 1), np.arange(size - high, size)])
    return index, np.where(index <= high, index, index - size)


def window(n, r_ref, offset, spread, pre, post):
    """First and last kept delay, from the rounded delay of the slope."""
    log2n = n.bit_length() - 1
    delta = -((signed32(r_ref) + (1 << (31 - log2n))) >> (32 - log2n))
    return offset - delta - pre, offset - delta + spread + post


# -----------------------------------------------------------------------------
# Set computation
# -----------------------------------------------------------------------------


def fill(ui, uq, size):
    """DC from the cubic rule at 0 and the guard line across the wrap, in place."""
    high = 13 * size // 32
    gap = 3 * size // 16
    taps = [size - 2, size - 1, 1, 2]
    for part in (ui, uq):
        acc = sum(w * part[:, t] for w, t in zip(DC_WEIGHTS, taps))
        part[:, 0] = _sat16((acc + (1 << 15)) >> 16)
        low = part[:, high].copy()
        step = part[:, size - high] - low
        for j in range(1, gap):
            weight = ((1 << 17) * j + gap) // (2 * gap)
            part[:, high + j] = low + ((weight * step + (1 << 15)) >> 16)


def inverse_input(n, spacing, captured, r_ref):
    """Slope-removed and filled grid (antennas, M), the inverse pass's input."""
    size = n // spacing
    index, point = grid_points(size)
    ci = np.real(captured).astype(np.int64)
    cq = np.imag(captured).astype(np.int64)
    ui = np.zeros_like(ci)
    uq = np.zeros_like(cq)
    theta = (-(point * spacing) * r_ref) & M32
    ui[:, index], uq[:, index] = rot(ci[:, index], cq[:, index], theta[None, :])
    fill(ui, uq, size)
    return ui + 1j * uq


def forward_inputs(n, spacing, response, first, last):
    """Turned taps of every residue from the impulse response in tap order.

    Returns the inputs (residues, antennas, M) and the bit length b.
    """
    size = n // spacing
    log2n = n.bit_length() - 1
    vi = np.real(response).astype(np.int64)
    vq = np.imag(response).astype(np.int64)
    delays = np.arange(first, last + 1)
    kept = delays % size
    b = engine.bitlength_max(vi[:, kept], vq[:, kept])
    if b <= 14:
        ti, tq = vi[:, kept] << (14 - b), vq[:, kept] << (14 - b)
    else:
        rnd = 1 << (b - 15)
        ti, tq = (vi[:, kept] + rnd) >> (b - 14), (vq[:, kept] + rnd) >> (b - 14)
    out = np.zeros((spacing,) + response.shape, dtype=complex)
    for residue in range(spacing):
        turn = (-residue * delays * (1 << (32 - log2n))) & M32
        xi, xq = rot(ti, tq, turn[None, :])
        out[residue][:, kept] = xi + 1j * xq
    return out, b


def compute_set(n, spacing, captured, r_ref, bexp_ref, offset, spread, pre, post, noisi=False):
    """One estimate set from the captured grid.

    captured is a complex integer array (antennas, M) holding the 16-bit grid
    value of each used grid point at its index (others ignored). Returns a
    dict with refused (and why), and for a set that is not refused the words
    q (antennas, N) in natural subcarrier order, e_set, b and the window.
    """
    size = n // spacing
    m = size.bit_length() - 1
    if noisi:
        return {"refused": "noisi"}
    if pre + spread + post + 1 > size:
        return {"refused": "window"}

    inv = engine.transform(inverse_input(n, spacing, captured, r_ref), m, inverse=True)
    if inv["sat_count"]:
        return {"refused": "saturation"}
    response = engine.natural(inv["re"], m) + 1j * engine.natural(inv["im"], m)

    first, last = window(n, r_ref, offset, spread, pre, post)
    inputs, b = forward_inputs(n, spacing, response, first, last)
    q = np.zeros((captured.shape[0], n), dtype=complex)
    bins = bitrev(np.arange(size), m)
    for residue in range(spacing):
        fwd = engine.transform(inputs[residue], m, fixed=True)
        if fwd["sat_count"]:
            return {"refused": "saturation"}
        k = (spacing * bins + residue + n // 2) % n
        q[:, k] = _sat16((fwd["re"] + 2) >> 2) + 1j * _sat16((fwd["im"] + 2) >> 2)

    e_set = bexp_ref + engine.halvings(m, True) + b - 16
    return {"refused": None, "q": q, "e_set": e_set, "b": b, "first": first, "last": last}


# -----------------------------------------------------------------------------
# Read path
# -----------------------------------------------------------------------------


def read(q, k, r_pred, p_pred, phi, p_set, e_set, bexp):
    """DFT value h of the items at subcarriers k (one word per item)."""
    k = np.asarray(k, dtype=np.int64)
    theta = (k * r_pred + p_pred + phi - p_set) & M32
    db = max(-15, min(15, e_set - bexp))
    return rot(np.real(q).astype(np.int64), np.imag(q).astype(np.int64), theta, db)


def use_dft(k, n, edge):
    """Data items of a selected symbol that take the DFT value."""
    return np.abs(np.asarray(k)) <= 13 * n // 32 - edge
