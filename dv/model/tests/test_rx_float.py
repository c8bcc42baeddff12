# =============================================================================
# test_rx_float.py : floating-point receiver chain
# =============================================================================

import numpy as np
import pytest

from vzmodel import channel, rx_float, tx
from vzmodel.tx import Config, Transmitter


@pytest.mark.parametrize("bits", tx.BITS_VALUES)
def test_maxlog_against_search(bits):
    rng = np.random.default_rng(bits)
    points, rows = tx.constellation(bits)
    y = rng.normal(size=200) * 1.2 + 1j * rng.normal(size=200) * 1.2
    g = rng.uniform(0.3, 3.0, size=200)
    llr = rx_float.maxlog_llr(y, g, bits)
    dist = np.abs(y[:, None] - g[:, None] * points[None, :]) ** 2
    for b in range(bits):
        one = rows[:, b] == 1
        expect = (dist[:, one].min(axis=1) - dist[:, ~one].min(axis=1)) / g
        assert np.allclose(llr[:, b], expect)


def test_llr_sign_convention():
    points, rows = tx.constellation(4)
    llr = rx_float.maxlog_llr(points, np.ones(points.size), 4)
    assert np.array_equal(rx_float.hard_bits(llr), rows.reshape(-1))
    assert np.all(llr[rows == 0] > 0)


def run_chain(cfgs, paths, snr=None, backoff=0, seed=1):
    samples, symbols = Transmitter(seed).frames(cfgs)
    rows = channel.Link(paths, snr_db=snr, seed=seed).apply(samples)
    return rx_float.FloatReceiver(rows, backoff=backoff).run(symbols), symbols


@pytest.mark.parametrize("bits", tx.BITS_VALUES)
def test_round_trip_flat(bits):
    cfg = Config(n=256, l=32, bits=bits, k=4)
    out, symbols = run_chain([cfg], [channel.flat()])
    assert len(out) == 4
    for res in out:
        assert np.array_equal(res.bits, res.tx.bits)
        assert rx_float.evm_db(res.combined, res.tx.points) < -200


def test_round_trip_multipath_all_sizes():
    rng = np.random.default_rng(7)
    for n in tx.N_VALUES:
        cfg = Config(n=n, l=n // 4, d=6, bits=2, k=3)
        paths = [channel.exponential_pdp(rng, 16, 3.0) for _ in range(2)]
        out, _ = run_chain([cfg], paths, backoff=8)
        for res in out:
            assert np.array_equal(res.bits, res.tx.bits)


def test_high_snr_hard_decisions():
    rng = np.random.default_rng(8)
    for bits in tx.BITS_VALUES:
        cfg = Config(n=1024, l=128, d=6, bits=bits, k=3)
        paths = [channel.exponential_pdp(rng, 8, 1.5, paths=4) for _ in range(4)]
        out, _ = run_chain([cfg], paths, snr=30 + 3 * bits, backoff=4, seed=bits)
        errors = sum(np.count_nonzero(r.bits != r.tx.bits) for r in out)
        assert errors == 0


def test_reinit_at_each_preamble():
    cfgs = [Config(n=256, l=32, d=12, k=4), Config(n=512, l=64, d=6, k=4, bits=6)]
    out, symbols = run_chain(cfgs, [channel.flat()])
    assert [r.tx.frame for r in out] == [0] * 4 + [1] * 4
    for res in out:
        assert np.array_equal(res.bits, res.tx.bits)


def test_awgn_evm_tracks_snr():
    cfg = Config(n=1024, l=64, d=6, bits=4, k=6)
    out, _ = run_chain([cfg], [channel.flat()], snr=25, seed=3)
    evm = rx_float.evm_db(np.concatenate([r.combined for r in out]),
                          np.concatenate([r.tx.points for r in out]))
    # data noise plus the noise of the pilot estimate, at most about 3 dB more
    assert -25.5 < evm < -21.5


@pytest.mark.parametrize("n,backoff", [(256, 8), (256, 32), (4096, 32)])
def test_pure_delay_interpolated_exactly(n, backoff):
    cfg = Config(n=n, l=64, b=16, d=24, bits=10, k=3)
    out, _ = run_chain([cfg], [channel.flat()], backoff=backoff)
    for res in out:
        assert np.array_equal(res.bits, res.tx.bits)
        assert rx_float.evm_db(res.combined, res.tx.points) < -200


def test_two_path_1024qam_inside_prefix():
    path = channel.Multipath(np.array([0, 2]), np.array([0.9, 0.4j]))
    cfg = Config(n=256, l=64, b=16, d=24, bits=10, k=4)
    out, _ = run_chain([cfg], [path], backoff=32)
    for res in out:
        assert np.array_equal(res.bits, res.tx.bits)


@pytest.mark.parametrize("d", tx.D_VALUES)
def test_cubic_polynomial_reproduced(d):
    n = 256
    gsp = d // 3
    ku = 13 * n // 32
    grid_k = np.array([g for g in range(-ku, ku + 1, gsp) if g != 0])
    k = np.arange(-ku, ku + 1)
    poly = np.poly1d([1e-5 + 2e-5j, -3e-4, 0.02j, 0.7])
    out = rx_float.interpolate_grid(k, grid_k, poly(grid_k)[None, :], 0.0)
    assert np.allclose(out[0], poly(k), rtol=0, atol=1e-9)
