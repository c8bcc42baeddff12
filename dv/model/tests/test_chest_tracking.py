# =============================================================================
# test_chest_tracking.py : antenna weights, usable symbols, rate conversion
# =============================================================================

import numpy as np
import pytest

from vzmodel import chest

FLOOR = chest.log2_q10(16)


# -----------------------------------------------------------------------------
# Antenna weights
# -----------------------------------------------------------------------------


def test_equal_noise_gives_zero_shifts():
    # a spread below one step of 1,024
    lam = [20000, 20900, 19900, 20200]
    assert list(chest.weight_shifts(lam, FLOOR, [True] * 4)) == [0, 0, 0, 0]


def test_shift_is_the_noise_ratio_rounded_down():
    # 20 dB more noise is log2(100) = 6.64, so u = 6
    strong = 20000
    weak = strong + round(1024 * np.log2(100))
    assert list(chest.weight_shifts([strong, weak], FLOOR, [True, True])) == [0, 6]
    assert list(chest.weight_shifts([weak, strong], FLOOR, [True, True])) == [6, 0]
    assert list(chest.weight_shifts([strong, strong + 1023], FLOOR, [True, True])) == [0, 0]


def test_shift_clamped_and_minimum_over_enabled_only():
    lam = [10000, 40000, 2000, 10000]
    shifts = chest.weight_shifts(lam, FLOOR, [True, True, False, True])
    assert list(shifts) == [0, 15, 0, 0]


def test_floor_applies_before_the_minimum():
    # both below the floor: equal after it
    assert list(chest.weight_shifts([100, 3000], FLOOR, [True, True])) == [0, 0]


def test_no_enabled_antenna_gives_zero_shifts():
    assert list(chest.weight_shifts([1000, 30000], FLOOR, [False, False])) == [0, 0]


# -----------------------------------------------------------------------------
# Rate conversion
# -----------------------------------------------------------------------------


def test_rate_table_ends():
    assert chest.rate_table(0) == 65536
    assert chest.rate_table(128) == round(2 ** 25 / 640)


@pytest.mark.parametrize("old, new", [((256, 64), (2048, 512)), ((4096, 1024), (256, 64)),
                                      ((1024, 32), (1024, 256)), ((512, 128), (256, 8)),
                                      ((2048, 8), (4096, 1024))])
@pytest.mark.parametrize("rate", [123456, -98765, 2 ** 22 - 1, -(2 ** 20)])
def test_conversion_keeps_the_drift_per_sample(old, new, rate):
    (n0, l0), (n1, l1) = old, new
    log2n0, log2n1 = int(np.log2(n0)), int(np.log2(n1))
    r, p = chest.convert_rates(rate & chest.M32, rate & chest.M32, l0 // 8, log2n0, l1 // 8,
                               log2n1)
    slope = rate * (1 + l1 / n1) / (1 + l0 / n0)
    phase = rate * (n1 + l1) / (n0 + l0)
    # RT(i) carries a relative error of at most 2^-17, the shifts round
    assert abs(chest._wrap(r, 32) - slope) <= 1 + abs(slope) * 2 ** -15
    assert abs(chest._wrap(p, 32) - phase) <= 1 + abs(phase) * 2 ** -15


def test_conversion_at_equal_prefix_share_keeps_the_slope_rate():
    # RT(128)·640 exceeds 2^25 by 128, a relative 2^-18
    rate = -765432
    r, _ = chest.convert_rates(rate & chest.M32, 0, 64 // 8, 8, 512 // 8, 11)
    assert abs(chest._wrap(r, 32) - rate) <= 1 + abs(rate) * 2 ** -18


# -----------------------------------------------------------------------------
# Usable symbols
# -----------------------------------------------------------------------------


def gaussian(rng, shape):
    return rng.normal(size=shape) + 1j * rng.normal(size=shape)


def noise_only_terms(rng, pilots, antennas, count, v=65536 // 3):
    """T of symbols whose pilots are unit-power noise against a unit stored value."""
    terms = []
    scale = 1 << 12
    for _ in range(count):
        ls = scale * gaussian(rng, (pilots, antennas))
        stored = scale * np.exp(2j * np.pi * rng.uniform(size=(pilots, antennas)))
        s_phi = np.sum(ls * np.conj(stored))
        e_each = [int(e) for e in np.sum(np.abs(ls - stored) ** 2, axis=0)]
        mag, _, shift = chest.angle_of(int(s_phi.real), int(s_phi.imag))
        terms.append(chest.usable_term(mag, shift, v, sum(e_each), max(e_each), pilots,
                                       antennas))
    return terms


def signal_terms(rng, pilots, antennas, count, snr_db, v=65536 // 3):
    terms = []
    scale = 1 << 12
    sigma = 10 ** (-snr_db / 20) / np.sqrt(2)
    for _ in range(count):
        h = np.exp(2j * np.pi * rng.uniform(size=(1, antennas)))
        noise = sigma * gaussian(rng, (pilots, antennas))
        ls = scale * (h + noise)
        stored = scale * h * np.ones((pilots, 1))
        s_phi = np.sum(ls * np.conj(stored))
        e_each = [int(e) for e in np.sum(np.abs(ls - stored) ** 2, axis=0)]
        mag, _, shift = chest.angle_of(int(s_phi.real), int(s_phi.imag))
        terms.append(chest.usable_term(mag, shift, v, sum(e_each), max(e_each), pilots,
                                       antennas))
    return terms


@pytest.mark.parametrize("pilots, antennas", [(6, 1), (17, 2), (68, 4), (554, 4)])
def test_noise_alone_is_not_usable(pilots, antennas):
    rng = np.random.default_rng(pilots * 10 + antennas)
    terms = noise_only_terms(rng, pilots, antennas, 200)
    assert max(terms) < chest.Q_USE, f"largest T {max(terms)} against Q_USE {chest.Q_USE}"


@pytest.mark.parametrize("pilots, antennas", [(17, 2), (68, 4), (554, 4)])
def test_clean_pilots_are_usable(pilots, antennas):
    rng = np.random.default_rng(pilots + antennas)
    terms = signal_terms(rng, pilots, antennas, 50, 20.0)
    assert min(terms) >= chest.Q_USE, f"smallest T {min(terms)} against Q_USE {chest.Q_USE}"


def test_zero_sum_is_not_usable():
    assert chest.usable_term(0, 0, 65536, 1000, 600, 17, 2) < chest.Q_USE


def test_antenna_term_follows_the_noise_shares():
    # one antenna holding all the noise counts as one, equal shares as all
    base = chest.usable_term(1 << 20, 0, 65536, 4000, 4000, 17, 1)
    assert chest.usable_term(1 << 20, 0, 65536, 4000, 4000, 17, 4) == base
    assert chest.usable_term(1 << 20, 0, 65536, 4000, 1000, 17, 4) == base + 2048
