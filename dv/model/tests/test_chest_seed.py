# =============================================================================
# test_chest_seed.py : rate seeds of the estimator model and the float chain
# =============================================================================

import numpy as np
import pytest

from vzmodel import chest, rx_float, tx
from vzmodel.tx import Config

TURN = 2.0 ** 32
LEVEL = 6000.0


TILT = 0.6


def spectrum(cfg, gains, phase, delay, rng=None, snr_db=None):
    """Received mantissas (N, antennas, 2) of every used subcarrier.

    Every used subcarrier carries its reference value, so the one spectrum
    serves a preamble and the pilots of any data symbol. The gain rises
    across the band, so the channel's power centroid is not at subcarrier 0.
    """
    n = cfg.n
    k = tx.subcarriers(n)
    ref = chest.Chest.reference(n) * tx.used_mask(n)
    rot = np.exp(1j * (phase + 2 * np.pi * k * delay / n))
    shape = (1 + TILT * k / cfg.ku) * rot
    y = gains[:, None] * ref[None, :] * shape[None, :] * LEVEL
    if snr_db is not None:
        sigma = LEVEL * 10 ** (-snr_db / 20) / np.sqrt(2)
        y = y + sigma * (rng.standard_normal(y.shape) + 1j * rng.standard_normal(y.shape))
    r = np.stack([np.round(y.real).T, np.round(y.imag).T], axis=2).astype(np.int64)
    return r


def descriptor(cfg, seq, sym, move=0, flags=0):
    return dict(seq=seq, sym=sym, n_code=cfg.n_code, d_code=cfg.d_code, move=move, bexp=0,
                flags=flags, k=cfg.k)


def seed_run(cfg, train_sym, phase_step, delay_step, move=0, train_flags=0, pre_flags=0,
             pre_cfg=None, num_ant=2, snr_db=None):
    """Preamble, tracking-only symbol train_sym, then the next preamble.

    Between the tracking-only symbol and the next preamble the common phase
    turns by phase_step and the delay grows by delay_step per symbol.
    Returns the model's output of the second preamble and the model.
    """
    rng = np.random.default_rng(5)
    gains = rng.uniform(0.5, 1.0, num_ant) * np.exp(2j * np.pi * rng.uniform(size=num_ant))
    model = chest.Chest(num_ant, 12)
    model.symbol(descriptor(cfg, 0, 0), spectrum(cfg, gains, 0.3, 1.0), 3, 1, 16)
    train = descriptor(cfg, 1, train_sym, flags=train_flags | 1 << chest.FLAG_TRAIN)
    model.symbol(train, spectrum(cfg, gains, 0.3, 1.0, rng, snr_db), 3, 1, 16)
    distance = cfg.k + 1 - train_sym
    pre_cfg = pre_cfg or cfg
    out = model.symbol(descriptor(pre_cfg, 2, 0, move=move, flags=pre_flags),
                       spectrum(pre_cfg, gains, 0.3 + distance * phase_step,
                                1.0 + distance * delay_step + move, rng, snr_db), 3, 1, 16)
    return out, model


def rate_units(radians):
    return radians / (2 * np.pi) * TURN


def centroid(cfg):
    k = tx.subcarriers(cfg.n)[tx.used_mask(cfg.n)]
    power = (1 + TILT * k / cfg.ku) ** 2
    return np.sum(k * power) / np.sum(power)


def phase_bound(cfg, out, slope, distance):
    """Error of the phase seed allowed by the error of the slope seed.

    The removal is exact but for the error of e, weighted by the channel's
    power centroid, and the first-order term x^3/3 of the specification.
    """
    radians = 2 * np.pi / TURN
    e_error = abs(out["seed_rate"] - slope) * distance * radians
    x = abs(slope) * distance * radians * cfg.ku
    return rate_units((e_error * abs(centroid(cfg)) + x ** 3 / 3) / distance + 3e-5)


@pytest.mark.parametrize("n,train_sym", [(1024, 2), (1024, 1), (4096, 3), (256, 5)])
def test_common_phase_seed(n, train_sym):
    cfg = Config(n=n, l=n // 4, b=16, d=12, bits=10, k={1024: 2, 4096: 4, 256: 8}[n])
    distance = cfg.k + 1 - train_sym
    # 0.021 rad of common phase and 8 ppm of sampling offset per symbol
    phase_step, delay_step = 0.021, 8e-6 * (cfg.n + cfg.l)
    out, model = seed_run(cfg, train_sym, phase_step, delay_step)
    slope = rate_units(2 * np.pi * delay_step / n)
    assert out["seed_kept"]
    assert abs(out["seed_rate"] - slope) < 0.02 * slope
    assert abs(out["seed_phase"] - rate_units(phase_step)) < phase_bound(cfg, out, slope, distance)
    assert model.p_rate == out["seed_phase"] & chest.M32
    assert model.r_rate == out["seed_rate"] & chest.M32
    assert distance in (1, 2, 4)


def test_common_phase_seed_needs_the_slope_removed():
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=2)
    delay_step = 10e-6 * (cfg.n + cfg.l)
    out, _ = seed_run(cfg, 2, 0.0, delay_step)
    assert out["seed_kept"]
    # without the removal the power centroid would carry the slope change into the phase
    assert 2 * np.pi * delay_step / cfg.n * centroid(cfg) > 0.01
    slope = rate_units(2 * np.pi * delay_step / cfg.n)
    assert abs(out["seed_phase"]) < phase_bound(cfg, out, slope, 1)
    assert phase_bound(cfg, out, slope, 1) < rate_units(0.01) / 20


def test_window_move_removed():
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=2)
    still, _ = seed_run(cfg, 2, 0.01, 0.008)
    moved, _ = seed_run(cfg, 2, 0.01, 0.008, move=-3)
    assert still["seed_kept"] and moved["seed_kept"]
    # the move is removed through the 10-bit phase table of the alignment
    assert abs(moved["seed_rate"] - still["seed_rate"]) < 0.01 * abs(still["seed_rate"])
    assert abs(moved["seed_phase"] - still["seed_phase"]) < rate_units(2e-4)


def test_no_seed_without_a_valid_record():
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=4)
    # distance 3 is not a power of two
    out, model = seed_run(cfg, 2, 0.02, 0.02)
    assert "seed_phase" not in out and model.p_rate == 0 and model.r_rate == 0
    # aborted tracking-only symbol leaves no record
    out, model = seed_run(cfg, 3, 0.02, 0.02, train_flags=1 << chest.FLAG_ABORT)
    assert "seed_phase" not in out and model.p_rate == 0
    # aborted preamble
    out, model = seed_run(cfg, 3, 0.02, 0.02, pre_flags=1 << chest.FLAG_ABORT)
    assert "seed_phase" not in out and model.p_rate == 0
    # another D at the preamble
    out, model = seed_run(cfg, 3, 0.02, 0.02, pre_cfg=Config(n=1024, l=256, b=16, d=24,
                                                             bits=10, k=4))
    assert "seed_phase" not in out and model.p_rate == 0


def test_phase_seed_follows_the_rate_bound():
    # 40 ppm of slope per symbol lies beyond the bound: neither rate is seeded
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=2)
    out, model = seed_run(cfg, 2, 0.02, 40e-6 * 1280)
    assert not out["seed_kept"]
    assert model.p_rate == 0 and model.r_rate == 0


def float_seed(cfg, train_sym, phase_step, delay_step, move=0):
    rng = np.random.default_rng(5)
    gains = rng.uniform(0.5, 1.0, 2) * np.exp(2j * np.pi * rng.uniform(size=2))
    grid = rx_float.TrackingGrid(1)

    def spectra(phase, delay):
        r = spectrum(cfg, gains, phase, delay)
        return (r[:, :, 0] + 1j * r[:, :, 1]).T

    grid.preamble(cfg, spectra(0.3, 1.0))
    grid.train(cfg, train_sym, spectra(0.3, 1.0), cfg.k + 1 - train_sym, False, 0)
    distance = cfg.k + 1 - train_sym
    grid.preamble(cfg, spectra(0.3 + distance * phase_step, 1.0 + distance * delay_step + move),
                  move)
    return grid


@pytest.mark.parametrize("move", [0, 2])
def test_float_chain_seeds_both_rates(move):
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=2)
    grid = float_seed(cfg, 1, 0.017, 0.008, move)
    assert abs(grid.rate_r - 2 * np.pi * 0.008 / cfg.n) < 0.02 * 2 * np.pi * 0.008 / cfg.n
    assert abs(grid.rate_p - 0.017) < 1e-4
