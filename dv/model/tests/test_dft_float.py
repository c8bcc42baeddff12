# =============================================================================
# test_dft_float.py : DFT-domain interpolation in floating point
# =============================================================================

import numpy as np
import pytest

from vzmodel import channel, dft_float, rx_float, tx
from vzmodel.tx import Config, Transmitter


def band_grid(n, spacing):
    ku = 13 * n // 32
    return np.array([g for g in range(-ku, ku + 1) if g % spacing == 0 and g != 0])


def full_grid(n, spacing):
    return np.array([g for g in range(-n // 2, n // 2, spacing) if g != 0])


def delayed(n, delays, taps, offset):
    """Response with every path moved by the window offset, natural order."""
    k = tx.subcarriers(n)
    return np.exp(-2j * np.pi * np.outer(k, np.asarray(delays) + offset) / n) @ np.asarray(taps)


def slope_of(n, delay):
    return -2 * np.pi * delay / n


# -----------------------------------------------------------------------------
# Exact cases
# -----------------------------------------------------------------------------


@pytest.mark.parametrize("n,spacing,delay,offset", [(1024, 2, 0, 8), (1024, 4, 37, 32),
                                                    (4096, 2, 5, 0), (256, 8, 3, 29)])
def test_pure_delay_reproduced(n, spacing, delay, offset):
    k = tx.subcarriers(n)
    h = delayed(n, [delay], [0.8 - 0.3j], offset)
    grid_k = band_grid(n, spacing)
    values = h[grid_k + n // 2][None, :]
    slope = slope_of(n, delay + offset)
    out = dft_float.dft_set(n, spacing, grid_k, values, slope, h[n // 2], offset, delay, 2, 3)
    band = np.abs(k) <= 13 * n // 32
    assert np.abs(out[0, band] - h[band]).max() < 1e-12


@pytest.mark.parametrize("n,spacing,lead", [(1024, 4, 0), (1024, 2, 6), (4096, 2, 11),
                                            (512, 8, 3)])
def test_no_guard_holes_exact(n, spacing, lead):
    """Taps filling the window on a grid of every multiple of G, DC given."""
    rng = np.random.default_rng(n + spacing)
    offset, spread, pre, post = 8, 20, 3, 4
    delays = np.arange(-pre, spread + post + 1)
    taps = rng.normal(size=(2, delays.size)) + 1j * rng.normal(size=(2, delays.size))
    # a slope lead samples past the offset puts the kept taps below tap 0
    slope = slope_of(n, offset + lead)
    h = np.stack([delayed(n, delays, row, offset) for row in taps])
    grid_k = full_grid(n, spacing)
    out = dft_float.dft_set(n, spacing, grid_k, h[:, grid_k + n // 2], slope, h[:, n // 2],
                            offset, spread, pre, post)
    assert np.abs(out - h).max() < 1e-10 * np.abs(h).max()


def test_tap_outside_window_dropped():
    n, spacing, offset = 1024, 2, 8
    h_in = delayed(n, [0, 3], [1.0, 0.5j], offset)
    h_out = delayed(n, [60], [0.25], offset)
    grid_k = full_grid(n, spacing)
    values = (h_in + h_out)[grid_k + n // 2][None, :]
    out = dft_float.dft_set(n, spacing, grid_k, values, slope_of(n, offset),
                            (h_in + h_out)[n // 2], offset, 10, 0, 4)
    assert np.abs(out[0] - h_in).max() < 1e-10


# -----------------------------------------------------------------------------
# Fill, refusal and edge band
# -----------------------------------------------------------------------------


def test_fill_line_across_wrap():
    n, spacing = 1024, 4
    grid_k = band_grid(n, spacing)
    flat = np.arange(grid_k.size, dtype=complex)[None, :] * (1 + 2j)
    out = dft_float.fill(n, spacing, grid_k, flat, 7 - 1j)
    size = n // spacing
    assert out[0, 0] == 7 - 1j
    last = grid_k[-1] // spacing
    guard = [(last + s) % size for s in range((grid_k[0] + n) // spacing - last + 1)]
    line = out[0, guard]
    assert len(guard) - 2 == size - grid_k.size - 1
    assert np.allclose(np.diff(line, 2), 0)
    assert line[0] == flat[0, -1] and line[-1] == flat[0, 0]


@pytest.mark.parametrize("n,spacing", [(1024, 4), (256, 8), (4096, 2)])
def test_window_longer_than_period_refused(n, spacing):
    size = n // spacing
    grid_k = band_grid(n, spacing)
    values = np.ones((1, grid_k.size), dtype=complex)
    args = (n, spacing, grid_k, values, 0.0, 1.0, 8)
    assert dft_float.dft_set(*args, size - 6, 3, 3) is None
    assert dft_float.dft_set(*args, None, 0, 0) is None
    assert dft_float.dft_set(*args, size - 8, 3, 4) is not None


def test_edge_band_keeps_cubic():
    n = 1024
    dft = np.full((2, n), 1.0 + 0j)
    cubic = np.full((2, n), 2.0 + 0j)
    out = dft_float.merge(n, dft, cubic, 5)
    k = tx.subcarriers(n)
    ku = 13 * n // 32
    assert np.all(out[:, np.abs(k) > ku - 5] == 2.0)
    assert np.all(out[:, np.abs(k) <= ku - 5] == 1.0)
    assert np.all(dft_float.merge(n, dft, cubic, 0)[:, np.abs(k) <= ku] == 1.0)


# -----------------------------------------------------------------------------
# Receiver chain in the DFT mode
# -----------------------------------------------------------------------------


@pytest.mark.parametrize("n,d,backoff", [(1024, 6, 8), (1024, 12, 32), (4096, 6, 8)])
def test_chain_pure_delay_exact(n, d, backoff):
    cfg = Config(n=n, l=256, d=d, bits=10, k=5)
    samples, symbols = Transmitter(3).frames([cfg])
    rows = channel.Link([channel.flat()] * 2, seed=3).apply(samples)
    receiver = rx_float.FloatReceiver(rows, backoff=backoff, dft=dft_float.DftWindow(2, 4, 0),
                                      spread=0)
    out = receiver.run(symbols)
    assert len(out) == 5
    for res in out:
        assert np.array_equal(res.bits, res.tx.bits)
        assert rx_float.evm_db(res.combined, res.tx.points) < -200


def test_chain_refused_window_falls_back_to_cubic():
    cfg = Config(n=1024, l=256, d=12, bits=4, k=4)
    rng = np.random.default_rng(5)
    paths = [channel.exponential_pdp(rng, 128, 12.0, spacing="uniform") for _ in range(2)]
    samples, symbols = Transmitter(5).frames([cfg])
    rows = channel.Link(paths, snr_db=20, seed=5).apply(samples)
    cubic = rx_float.FloatReceiver(rows, backoff=8).run(symbols)
    refused = rx_float.FloatReceiver(rows, backoff=8, dft=dft_float.DftWindow(100, 100, 0),
                                     spread=60).run(symbols)
    used = rx_float.FloatReceiver(rows, backoff=8, dft=dft_float.DftWindow(4, 40, 0),
                                  spread=60).run(symbols)
    for a, b, c in zip(cubic, refused, used):
        assert np.array_equal(a.estimate, b.estimate)
        assert not np.array_equal(a.estimate, c.estimate)
