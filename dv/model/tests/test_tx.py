# =============================================================================
# test_tx.py : frame format of the transmitter model
# =============================================================================

import itertools

import numpy as np
import pytest

from vzmodel import tx
from vzmodel.tx import Config, Transmitter

SIZES = tx.N_VALUES


def test_lfsr_recurrence():
    # c(m) = c(m-11) XOR c(m-9), with the all-ones start read as c(m < 0) = 1
    c = tx.reference_sequence(64)
    history = [1] * 11
    for m in range(64):
        value = history[m] ^ history[m + 2]
        history.append(value)
        assert c[m] == value
    assert list(c[:11]) == [0] * 9 + [1, 1]


def test_lfsr_period_is_maximal():
    c = tx.reference_sequence(2 * 2047)
    assert np.array_equal(c[:2047], c[2047:])
    assert all(not np.array_equal(c[:64], c[p:p + 64]) for p in range(1, 2047 - 64))
    assert int(c[:2047].sum()) == 1024


@pytest.mark.parametrize("n", SIZES)
def test_used_band(n):
    k = tx.subcarriers(n)
    used = tx.used_mask(n)
    assert k[0] == -n // 2 and k[-1] == n // 2 - 1
    assert used.sum() == 2 * 13 * n // 32
    assert not used[k == 0].any()
    assert tx.Config(n=n).ku == {256: 104, 512: 208, 1024: 416, 2048: 832, 4096: 1664}[n]


@pytest.mark.parametrize("n", SIZES)
def test_preamble_halves(n):
    cfg = Config(n=n, l=n // 8, k=1)
    samples, symbols = Transmitter(3).frames([cfg])
    pre = symbols[0]
    body = samples[pre.body_start: pre.body_start + n]
    assert np.allclose(body[: n // 2], body[n // 2:], atol=1e-9 * np.abs(body).max())
    assert np.allclose(samples[pre.start: pre.body_start], body[n - cfg.l:])
    freq = np.fft.fftshift(np.fft.fft(body)) / tx.time_scale(n)
    k = tx.subcarriers(n)
    expect = np.where(tx.preamble_mask(n), tx.reference_values(n), 0)
    assert np.allclose(freq, expect, atol=1e-9)
    assert np.all(freq[k % 2 != 0] == pytest.approx(0, abs=1e-9))


@pytest.mark.parametrize("d", tx.D_VALUES)
@pytest.mark.parametrize("n", (256, 1024))
def test_pilot_positions(n, d):
    cfg = Config(n=n, l=n // 8, d=d, k=6)
    k = tx.subcarriers(n)
    used = tx.used_mask(n)
    union = np.zeros(n, dtype=bool)
    for j in range(1, 7):
        offset = ((j - 1) % 3) * d // 3
        mask = tx.pilot_mask(cfg, j)
        assert np.array_equal(mask, used & ((k - offset) % d == 0))
        assert np.all(k[mask] % (d // 3) == 0)
        if j <= 3:
            union |= mask
    grid = used & (k % (d // 3) == 0)
    assert np.array_equal(union, grid)
    assert np.array_equal(tx.pilot_mask(cfg, 1), tx.pilot_mask(cfg, 4))


def test_pilot_negative_modulo():
    cfg = Config(n=256, l=32, d=12)
    mask = tx.pilot_mask(cfg, 2)
    k = tx.subcarriers(256)
    assert mask[k == -8] and mask[k == 4] and not mask[k == -4]


@pytest.mark.parametrize("bits", tx.BITS_VALUES)
def test_qam_unit_power_and_gray(bits):
    points, rows = tx.constellation(bits)
    assert np.mean(np.abs(points) ** 2) == pytest.approx(1.0)
    assert len(set(np.round(points, 12))) == 1 << bits
    step = 2 * tx.pam_scale(bits)
    for p, q in itertools.combinations(range(points.size), 2):
        dist = abs(points[p] - points[q])
        if abs(dist - step) < 1e-9:
            assert np.sum(rows[p] != rows[q]) == 1


@pytest.mark.parametrize("bits", tx.BITS_VALUES)
def test_qam_bit_order(bits):
    half = bits // 2
    levels = 1 << half
    scale = tx.pam_scale(bits)
    # b0 is the in-phase MSB: all-zero bits give the lowest level on both axes
    assert tx.qam_map(np.zeros(bits, int), bits)[0] == pytest.approx(
        -(levels - 1) * scale * (1 + 1j))
    # b0 alone set: in-phase code 100.. whose Gray inverse is 11..1, the top level
    first = np.zeros(bits, int)
    first[0] = 1
    point = tx.qam_map(first, bits)[0]
    assert point.real == pytest.approx((levels - 1) * scale)
    assert point.imag == pytest.approx(-(levels - 1) * scale)
    # b(m/2) alone set moves only the quadrature axis
    second = np.zeros(bits, int)
    second[half] = 1
    point = tx.qam_map(second, bits)[0]
    assert point.real == pytest.approx(-(levels - 1) * scale)
    assert point.imag == pytest.approx((levels - 1) * scale)


def test_qpsk_values():
    c = 1 / np.sqrt(2)
    expect = {(0, 0): -c - 1j * c, (0, 1): -c + 1j * c, (1, 0): c - 1j * c, (1, 1): c + 1j * c}
    for bits, value in expect.items():
        assert tx.qam_map(np.array(bits), 2)[0] == pytest.approx(value)


@pytest.mark.parametrize("bits", tx.BITS_VALUES)
def test_data_symbol_content(bits):
    cfg = Config(n=512, l=64, d=12, bits=bits, k=4)
    samples, symbols = Transmitter(5).frames([cfg])
    for sym in symbols[1:]:
        body = samples[sym.body_start: sym.end]
        freq = np.fft.fftshift(np.fft.fft(body)) / tx.time_scale(cfg.n)
        data = tx.data_mask(cfg, sym.index)
        pilots = tx.pilot_mask(cfg, sym.index)
        assert sym.bits.size == data.sum() * bits
        assert np.allclose(freq[data], sym.points, atol=1e-9)
        assert np.allclose(freq[data], tx.qam_map(sym.bits, bits), atol=1e-9)
        assert np.allclose(freq[pilots], tx.reference_values(cfg.n)[pilots], atol=1e-9)
        assert np.allclose(freq[~tx.used_mask(cfg.n)], 0, atol=1e-9)


def test_frame_layout_and_changes():
    configs = [Config(n=256, l=32, k=3), Config(n=512, l=16, b=8, k=2, bits=6),
               Config(n=256, l=64, k=1)]
    samples, symbols = Transmitter(7).frames(configs, start=100)
    assert len(symbols) == 4 + 3 + 2
    assert samples.size == sum(c.frame_len for c in configs)
    time = 100
    for sym in symbols:
        assert sym.start == time
        time = sym.end
    assert [s.frame for s in symbols] == [0] * 4 + [1] * 3 + [2] * 2
    assert [s.index for s in symbols] == [0, 1, 2, 3, 0, 1, 2, 0, 1]
    assert symbols[5].cfg.bits == 6


def test_input_level():
    cfg = Config(n=1024, l=256, k=40)
    samples, symbols = Transmitter(9).frames([cfg])
    data = np.concatenate([samples[s.start: s.end] for s in symbols[1:]])
    rms = np.sqrt(np.mean(data.real ** 2))
    assert rms == pytest.approx(tx.INPUT_RMS, rel=0.03)
    i, q = tx.quantize(samples)
    assert np.abs(i).max() < tx.SAMPLE_MAX and np.abs(q).max() < tx.SAMPLE_MAX


def test_seed_repeats():
    cfg = Config(n=256, l=32, k=2)
    first = Transmitter(4).frames([cfg])[0]
    again = Transmitter(4).frames([cfg])[0]
    other = Transmitter(5).frames([cfg])[0]
    assert np.array_equal(first, again)
    assert not np.array_equal(first, other)


def test_codes_and_legality():
    cfg = Config(n=2048, l=512, b=32, d=24, bits=10, k=255)
    assert cfg.codes() == dict(n=3, l=64, b=2, d=2, m=4, k=255)
    assert Config.from_codes(**cfg.codes()) == cfg
    assert cfg.is_legal(2048) and not cfg.is_legal(1024)
    assert not Config(n=256, l=72).is_legal()
    assert not Config(n=256, l=12).is_legal()
    assert not Config(n=256, l=8, b=16).is_legal()
    assert tx.DEFAULT.codes() == dict(n=2, l=32, b=1, d=1, m=1, k=16)
