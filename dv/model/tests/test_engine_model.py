# =============================================================================
# test_engine_model.py : transform engine model against NumPy
# =============================================================================

import math

import numpy as np
import pytest

from vzmodel import chest_engine as engine
from vzmodel import fft

SIZES = range(engine.LOG2_MMIN, 12)


def disk(rng, ants, size, radius):
    """Integer inputs uniform in a disk, so every magnitude stays within radius."""
    r = radius * np.sqrt(rng.uniform(size=(ants, size)))
    x = r * np.exp(2j * np.pi * rng.uniform(size=(ants, size)))
    return np.trunc(x.real) + 1j * np.trunc(x.imag)


@pytest.mark.parametrize("m", SIZES)
@pytest.mark.parametrize("inverse,fixed", [(True, False), (False, True), (False, False)])
def test_within_bound(m, inverse, fixed):
    rng = np.random.default_rng(16 * m + 2 * inverse + fixed)
    radius = engine.safe_input(m, True) if fixed else 32760
    for ants in (1, 2, 4):
        for x in (disk(rng, ants, 1 << m, radius),
                  np.full((ants, 1 << m), radius * (0.6 + 0.8j)).round()):
            out = engine.transform(x, m, inverse, fixed)
            error = np.abs(out["re"] + 1j * out["im"] - engine.reference(x, m, inverse, fixed))
            assert out["sat_count"] == 0
            assert error.max() <= engine.error_bound(m, fixed)


def test_bound_table():
    halving = [9.0, 9.7, 13.1, 13.8, 17.2, 17.9, 21.4]
    schedule = [30.2, 49.5, 76.8, 142.8, 197.4, 340.6, 449.9]
    safe = [8190, 4094, 4093, 2045, 2044, 1021, 1020]
    for m, a, b, c in zip(SIZES, halving, schedule, safe):
        assert math.ceil(10 * engine.error_bound(m)) / 10 == a
        assert math.ceil(10 * engine.error_bound(m, True)) / 10 == b
        assert engine.safe_input(m, True) == c


@pytest.mark.parametrize("m", (8, 10, 11))
def test_halving_forward_is_the_fft(m):
    rng = np.random.default_rng(m)
    x = disk(rng, 4, 1 << m, 30000)
    re, im, _ = fft.core(x, m)
    out = engine.transform(x, m)
    assert np.array_equal(out["re"], re) and np.array_equal(out["im"], im)


@pytest.mark.parametrize("m", SIZES)
def test_inverse_is_swapped_forward(m):
    rng = np.random.default_rng(m + 40)
    x = disk(rng, 2, 1 << m, 30000)
    swap = np.imag(x) + 1j * np.real(x)
    forward = engine.transform(swap, m)
    inverse = engine.transform(x, m, inverse=True)
    assert np.array_equal(inverse["re"], forward["im"])
    assert np.array_equal(inverse["im"], forward["re"])


def test_peak_bit_length():
    x = np.zeros((2, 32), dtype=complex)
    x[1, 0] = 1000 - 3j
    out = engine.transform(x, 5)
    # 4·1000/32 = 125 on every tap of antenna 1
    assert np.all(out["re"][1] == 125)
    assert out["b"] == 7


@pytest.mark.parametrize("m", (5, 8, 11))
def test_saturation_flagged_and_counted(m):
    # a full-scale constant adds in phase at bin 0 beyond the keeping stages' guard
    size = 1 << m
    x = np.full((4, size), 20000 + 0j)
    x[1] = 0
    out = engine.transform(x, m, fixed=True)
    assert out["sat"][0, 0] and not out["sat"][1].any()
    assert out["sat_count"] == int(out["sat"].sum()) > 0
    assert np.abs(out["re"]).max() == fft.DATA_MAX
