# =============================================================================
# test_channel.py : channel and front-end strobe model
# =============================================================================

import numpy as np
import pytest

from vzmodel import channel, tx


def test_pdp_shape():
    rng = np.random.default_rng(1)
    for _ in range(20):
        path = channel.exponential_pdp(rng, 128, 10.0)
        assert path.delays.size == channel.PATHS
        assert path.delays[0] == 0 and path.max_delay < 128
        assert np.unique(path.delays).size == channel.PATHS
        assert path.powers.sum() == pytest.approx(1.0)


def test_pdp_decay():
    rng = np.random.default_rng(2)
    trms = 6.0
    total = np.zeros(15)
    for _ in range(4000):
        path = channel.exponential_pdp(rng, 15, trms, spacing="uniform")
        # undo the unit-power scaling on the expected profile sum
        total += path.powers
    total /= total.sum()
    expect = np.exp(-np.arange(15) / trms)
    expect /= expect.sum()
    assert np.allclose(total, expect, rtol=0.1, atol=2e-3)


def test_residual_delay():
    path = channel.Multipath(np.array([0, 10, 40]), np.sqrt(np.array([0.9, 0.095, 0.005])) + 0j)
    assert path.residual_delay(0.01) == 11
    assert path.residual_delay(0.001) == 41
    assert path.residual_delay(0.2) == 1


def test_response_matches_dft():
    rng = np.random.default_rng(3)
    path = channel.exponential_pdp(rng, 64, 8.0)
    h = np.zeros(256, complex)
    h[: path.max_delay + 1] = path.impulse()
    assert np.allclose(np.fft.fftshift(np.fft.fft(h)), path.response(256))


def test_resample_identity_and_drift():
    n = np.arange(4000)
    tone = np.exp(2j * np.pi * 0.05 * n)
    same = channel.resample(tone, 0.0)
    assert np.allclose(same[100:3000], tone[100:3000], atol=1e-4)
    drift = 100e-6
    moved = channel.resample(tone, drift)
    t = np.arange(moved.size) * (1 + drift)
    assert np.allclose(moved[100:3000], np.exp(2j * np.pi * 0.05 * t[100:3000]), atol=1e-4)


def test_awgn_level_and_cfo():
    x = np.full(200000, tx.INPUT_RMS * (1 + 1j))
    link = channel.Link([channel.flat()], snr_db=20, seed=4)
    y = link.apply(x)[0]
    noise = y - x
    snr = 10 * np.log10(2 * tx.INPUT_RMS ** 2 / np.mean(np.abs(noise) ** 2))
    assert snr == pytest.approx(20, abs=0.1)
    link = channel.Link([channel.flat()], cfo=1e-3)
    y = link.apply(np.ones(1000, complex))[0]
    assert np.angle(y[1:] * np.conj(y[:-1])) == pytest.approx(np.full(999, 2 * np.pi * 1e-3))


def test_strobe_skew_and_gaps():
    rows = np.arange(2 * 50).reshape(2, 50) * (1 + 2j)
    s = channel.strobe(rows, 4, skew=[0, 3, 1, 2])
    assert s.valid[:, 0].sum() == 50 and s.valid[:, 1].sum() == 50
    assert not s.valid[:, 2:].any()
    assert np.array_equal(np.flatnonzero(s.valid[:, 0]), 4 * np.arange(50))
    assert np.array_equal(np.flatnonzero(s.valid[:, 1]), 4 * np.arange(50) + 3)
    assert np.array_equal(s.i[s.valid[:, 1], 1], np.arange(50, 100))
    assert np.array_equal(s.q[s.valid[:, 0], 0], 2 * np.arange(50))
    g = channel.strobe(rows, 2, gap_every=10)
    frames = np.flatnonzero(g.valid[:, 0]) // 4
    assert np.all(np.diff(frames) >= 1) and np.sum(np.diff(frames) == 2) == 4
    r = channel.strobe(rows, 2, gap_prob=0.2, seed=5)
    assert r.valid[:, 0].sum() == 50 and r.cycles > s.cycles
    for cycles in (s, g, r):
        per_frame = cycles.valid.reshape(-1, 4, cycles.valid.shape[1]).sum(axis=1)
        assert per_frame.max() <= 1
