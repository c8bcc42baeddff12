# =============================================================================
# dft_float.py : DFT-domain channel interpolation in floating point
# =============================================================================

from dataclasses import dataclass

import numpy as np

from .tx import subcarriers


@dataclass(frozen=True)
class DftWindow:
    """Margins in samples and edge band in subcarriers of the DFT mode."""

    pre: int
    post: int
    edge: int


# -----------------------------------------------------------------------------
# Grid fill
# -----------------------------------------------------------------------------


def fill(n, spacing, grid_k, flat, dc):
    """Grid in transform order (antennas, N/G), DC and guard band filled.

    grid_k is sorted, symmetric and holds no 0. The guard points lie on the
    straight line from the last grid point to the first across the wrap.
    """
    size = n // spacing
    out = np.zeros((flat.shape[0], size), dtype=complex)
    out[:, (grid_k // spacing) % size] = flat
    out[:, 0] = dc
    last = grid_k[-1] // spacing
    span = (grid_k[0] + n) // spacing - last
    for step in range(1, span):
        out[:, (last + step) % size] = flat[:, -1] + (flat[:, 0] - flat[:, -1]) * step / span
    return out


# -----------------------------------------------------------------------------
# Window and transforms
# -----------------------------------------------------------------------------


def window(n, slope, offset, spread, pre, post):
    """Kept delays in samples, unwrapped, from the first path less pre.

    The first path lies at offset - delta, delta being the delay of the
    slope, rounded to the nearest tap.
    """
    delta = -slope * n / (2 * np.pi)
    first = int(np.rint(offset - delta)) - pre
    return np.arange(first, first + pre + spread + post + 1)


def response(n, spacing, grid_k, values, slope, dc):
    """Impulse response of period N/G in the frame of the slope."""
    flat = values * np.exp(-1j * slope * grid_k)[None, :]
    return np.fft.ifft(fill(n, spacing, grid_k, flat, dc), axis=-1)


def forward(n, spacing, taps, delays):
    """Spectrum at every subcarrier, natural order, from taps at unwrapped delays.

    taps has the delays on its last axis. The residue turn uses the unwrapped
    delay, because exp(-j2πrd/N) has period N and not N/G in d.
    """
    size = n // spacing
    out = np.zeros(taps.shape[:-1] + (n,), dtype=complex)
    rows = np.arange(-size // 2, size // 2)
    for residue in range(spacing):
        turned = np.zeros(taps.shape[:-1] + (size,), dtype=complex)
        turned[..., delays % size] = taps * np.exp(-2j * np.pi * residue * delays / n)
        spectrum = np.fft.fft(turned, axis=-1)
        out[..., spacing * rows + residue + n // 2] = spectrum[..., rows % size]
    return out


def dft_set(n, spacing, grid_k, values, slope, dc, offset, spread, pre, post):
    """DFT-interpolated estimate of every subcarrier, or None when refused.

    values holds the grid values of grid_k per antenna, slope the reference
    slope in radians per subcarrier, dc the cubic value at subcarrier 0, offset
    the window's offset into the prefix and spread the delay spread, both in
    samples. A window longer than N/G taps is refused.
    """
    if spread is None or pre + spread + post + 1 > n // spacing:
        return None
    impulse = response(n, spacing, grid_k, values, slope, dc)
    delays = window(n, slope, offset, spread, pre, post)
    taps = impulse[:, delays % (n // spacing)]
    return forward(n, spacing, taps, delays) * np.exp(1j * slope * subcarriers(n))[None, :]


def edge_items(n, edge):
    """Subcarriers within the edge band of either band edge."""
    return np.abs(subcarriers(n)) > 13 * n // 32 - edge


def merge(n, dft, cubic, edge):
    """DFT estimate with the cubic value kept in the edge band."""
    return np.where(edge_items(n, edge)[None, :], cubic, dft)
