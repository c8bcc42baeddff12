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

# Seed criteria of Seed Calibration, rad per symbol
E_SEED = 0.3
P_BAD = 0.01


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


def descriptor(cfg, seq, sym, move=0, flags=0, bexp=0):
    return dict(seq=seq & 0xFFFF, sym=sym, n_code=cfg.n_code, l_code=cfg.l_code,
                d_code=cfg.d_code, move=move, bexp=bexp, flags=flags, k=cfg.k)


def seed_run(cfg, train_sym, phase_step, delay_step, move=0, train_flags=0, pre_flags=0,
             pre_cfg=None, num_ant=2, snr_db=None, seq0=0, gap_at=None, train_bexp=0,
             train_scale=None, realization=5):
    """Preamble, tracking-only symbol train_sym, then the next preamble.

    The symbols of the lock frame after train_sym are aborted tracking-only
    symbols. Between the tracking-only symbol and the next preamble the
    common phase turns by phase_step and the delay grows by delay_step per
    symbol. gap_at skips the sequence number of that symbol and every one
    after it. train_bexp gives the tracking-only symbol a block exponent
    that much higher and train_scale (train_bexp unless given) scales its
    mantissas by 2^-train_scale. Returns the
    model's output of the second preamble and the model.
    """
    rng = np.random.default_rng(realization)
    gains = rng.uniform(0.5, 1.0, num_ant) * np.exp(2j * np.pi * rng.uniform(size=num_ant))
    model = chest.Chest(num_ant, 12)
    seq = seq0
    model.symbol(descriptor(cfg, seq, 0), spectrum(cfg, gains, 0.3, 1.0), 3, 1, 16)
    seq += 1
    train = descriptor(cfg, seq, train_sym, flags=train_flags | 1 << chest.FLAG_TRAIN,
                       bexp=train_bexp)
    received = spectrum(cfg, gains, 0.3, 1.0, rng, snr_db)
    scale = train_bexp if train_scale is None else train_scale
    model.symbol(train, np.round(received * 2.0 ** -scale).astype(np.int64), 3, 1, 16)
    distance = cfg.k + 1 - train_sym
    for j in range(train_sym + 1, cfg.k + 1):
        seq += 2 if gap_at == j else 1
        skipped = descriptor(cfg, seq, j, flags=1 << chest.FLAG_TRAIN | 1 << chest.FLAG_ABORT)
        model.symbol(skipped, received, 3, 1, 16)
    seq += 2 if gap_at == 0 else 1
    pre_cfg = pre_cfg or cfg
    out = model.symbol(descriptor(pre_cfg, seq, 0, move=move, flags=pre_flags),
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
    power centroid, and a third-order term x^3/3 in the band-edge turn x.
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
    assert out["seed_kept"] and out["seed_phase_kept"]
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


def band_edge_error(cfg, rate, true_rate):
    """Band-edge rate error of a slope seed in rad per symbol."""
    return abs(rate - true_rate) * 2 * np.pi / TURN * cfg.ku


def test_record_needs_every_sequence_number():
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=4)
    # two symbols to the preamble through an aborted tracking-only one
    out, model = seed_run(cfg, 3, 0.01, 0.008)
    assert out["seed_kept"] and model.r_rate != 0
    # a gap after the record voids it, also when the preamble carries the target number
    out, model = seed_run(cfg, 3, 0.01, 0.008, gap_at=4)
    assert "seed_rate" not in out and model.r_rate == 0 and model.p_rate == 0
    # the preamble itself one number late
    out, model = seed_run(cfg, 3, 0.01, 0.008, gap_at=0)
    assert "seed_rate" not in out and model.r_rate == 0 and model.p_rate == 0
    # the numbers wrap modulo 2^16
    out, model = seed_run(cfg, 3, 0.01, 0.008, seq0=0xFFFE)
    assert out["seed_kept"] and model.r_rate != 0


def test_l_change_drops_both_seeds():
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=2)
    out, model = seed_run(cfg, 2, 0.01, 50e-6 * 1280, pre_cfg=Config(n=1024, l=64, b=16, d=12,
                                                                     bits=10, k=2))
    assert "seed_rate" not in out and model.r_rate == 0 and model.p_rate == 0


def test_seed_alignment_never_scales_up():
    # a record with a higher block exponent seeds exactly as one with the preamble's
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=2)
    higher, _ = seed_run(cfg, 2, 0.01, 0.008, train_bexp=1)
    same, _ = seed_run(cfg, 2, 0.01, 0.008, train_bexp=0, train_scale=1)
    assert higher["seed_kept"]
    assert higher["seed_rate"] == same["seed_rate"]
    assert higher["seed_phase"] == same["seed_phase"]


def test_spread_gate_arithmetic():
    t = 256
    # halves 2^-4 rad apart pass exactly at tan = T 2^-12 and fail one step beyond
    big = 1 << 40
    assert chest.spread_gate((big, 0), (big, big * t >> 12), t)[0]
    assert not chest.spread_gate((big, 0), (big, (big * t >> 12) + (big >> 16)), t)[0]
    # opposite halves, a zero half and an orthogonal pair never pass
    assert not chest.spread_gate((big, 0), (-big, 0), 1023)[0]
    assert not chest.spread_gate((0, 0), (big, 0), 1023)[0]
    assert not chest.spread_gate((0, big), (big, 0), 1023)[0]
    # the most negative 48-bit parts are normalized into [-2^17, 2^17)
    low = -(1 << 47)
    passed, xr, xi = chest.spread_gate((low, low), (low, low), 0)
    assert passed and xr == 2 * (1 << 34) and xi == 0
    assert chest.normalize_half(low, (1 << 47) - 1) == (-(1 << 17), (1 << 17) - 1)
    assert chest.normalize_half(-5, 3) == (-5, 3)


def test_plausibility_bound():
    # noiseless drift of 1.2 samples per symbol: the gate passes, the bound drops the seed
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=2)
    out, model = seed_run(cfg, 2, 0.01, 1.2)
    assert out["seed_gate"] and not out["seed_plausible"]
    assert abs(out["seed_rate"]) >= chest.rate_bound(10)
    assert not out["seed_kept"] and not out["seed_phase_kept"]
    assert model.r_rate == 0 and model.p_rate == 0
    assert [chest.rate_bound(b) for b in range(8, 13)] == [1 << 22] * 3 + [1 << 21, 1 << 20]


@pytest.mark.parametrize("train_sym", [8, 7, 5])
def test_seed_at_400ppm(train_sym):
    # N 256, L 32 at 400 ppm, d 1, 2 and 4
    cfg = Config(n=256, l=32, b=8, d=6, bits=10, k=8)
    distance = cfg.k + 1 - train_sym
    delay_step = 400e-6 * (cfg.n + cfg.l)
    out, model = seed_run(cfg, train_sym, 0.01, delay_step)
    slope = rate_units(2 * np.pi * delay_step / cfg.n)
    assert out["seed_kept"] and abs(out["seed_rate"] - slope) < 0.05 * slope
    limit = chest.PHASE_SEED_LIMIT[cfg.n_code]
    assert out["seed_phase_kept"] == (abs(out["seed_e"]) <= limit)
    assert model.r_rate == out["seed_rate"] & chest.M32
    if out["seed_phase_kept"]:
        assert model.p_rate == out["seed_phase"] & chest.M32
        assert abs(out["seed_phase"] - rate_units(0.01)) < phase_bound(cfg, out, slope, distance)
    else:
        assert model.p_rate == 0


def test_phase_seed_limit():
    # N 1,024 at 300 ppm over d 4: the slope seeds, the band-edge turn is beyond x_max
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=8)
    delay_step = 300e-6 * (cfg.n + cfg.l)
    out, model = seed_run(cfg, 5, 0.01, delay_step)
    slope = rate_units(2 * np.pi * delay_step / cfg.n)
    assert out["seed_kept"] and abs(out["seed_rate"] - slope) < 0.05 * slope
    x = 2 * np.pi * abs(out["seed_e"]) * cfg.ku / TURN
    assert x > chest.X_MAX and not out["seed_phase_kept"]
    assert model.p_rate == 0 and model.r_rate == out["seed_rate"] & chest.M32


def test_phase_seed_limit_table():
    for code in range(5):
        n = 256 << code
        assert chest.PHASE_SEED_LIMIT[code] == chest.phase_seed_limit(chest.X_MAX, n)
    # c and U are sized for the largest limit
    assert chest.PHASE_SEED_LIMIT[0] < 1 << 22
    assert (chest.PHASE_SEED_LIMIT[0] * chest.TWO_PI_Q13 >> 16) < 1 << 21


@pytest.mark.parametrize("num_ant", [1, 2])
def test_noisy_seed_without_drift(num_ant):
    # 5 dB tracking-only symbols and preambles without drift
    cfg = Config(n=1024, l=128, b=16, d=24, bits=4, k=2)
    runs = 50
    taken = bad = 0
    for realization in range(runs):
        out, model = seed_run(cfg, 2, 0.0, 0.0, num_ant=num_ant, snr_db=5.0,
                              realization=1000 + realization)
        if out["seed_kept"]:
            taken += 1
            bad += band_edge_error(cfg, out["seed_rate"], 0.0) > E_SEED
        else:
            assert model.r_rate == 0 and model.p_rate == 0
    assert bad <= P_BAD * runs, f"{bad} of {taken} taken seeds beyond E_SEED"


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
