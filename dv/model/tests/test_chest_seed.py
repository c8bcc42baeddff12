# =============================================================================
# test_chest_seed.py : rate seeds of the estimator model and the float chain
# =============================================================================

import itertools

import numpy as np
import pytest

from vzmodel import chest, rx_float, tx
from vzmodel.tx import Config

TURN = 2.0 ** 32
LEVEL = 6000.0
TILT = 0.6

# Seed criteria of Seed Calibration, rad per symbol
E_FLOOR = 0.016
E_PHASE = 0.004
P_BAD = 0.01


def spectrum(cfg, gains, phase, delay, rng=None, snr_db=None, preamble=False):
    """Received mantissas (N, antennas, 2) of every used subcarrier.

    Every used subcarrier of a data symbol carries its reference value, so
    the one spectrum serves the pilots of any stagger phase. A preamble
    leaves its odd subcarriers empty. The gain rises across the band, so the
    channel's power centroid is not at subcarrier 0.
    """
    n = cfg.n
    k = tx.subcarriers(n)
    mask = tx.preamble_mask(n) if preamble else tx.used_mask(n)
    ref = chest.Chest.reference(n) * mask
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
    ant_en = (1 << num_ant) - 1
    seq = seq0
    model.symbol(descriptor(cfg, seq, 0), spectrum(cfg, gains, 0.3, 1.0, preamble=True), ant_en,
                 1, 16)
    seq += 1
    train = descriptor(cfg, seq, train_sym, flags=train_flags | 1 << chest.FLAG_TRAIN,
                       bexp=train_bexp)
    received = spectrum(cfg, gains, 0.3, 1.0, rng, snr_db)
    scale = train_bexp if train_scale is None else train_scale
    model.symbol(train, np.round(received * 2.0 ** -scale).astype(np.int64), ant_en, 1, 16)
    distance = cfg.k + 1 - train_sym
    for j in range(train_sym + 1, cfg.k + 1):
        seq += 2 if gap_at == j else 1
        skipped = descriptor(cfg, seq, j, flags=1 << chest.FLAG_TRAIN | 1 << chest.FLAG_ABORT)
        model.symbol(skipped, received, ant_en, 1, 16)
    seq += 2 if gap_at == 0 else 1
    pre_cfg = pre_cfg or cfg
    out = model.symbol(descriptor(pre_cfg, seq, 0, move=move, flags=pre_flags),
                       spectrum(pre_cfg, gains, 0.3 + distance * phase_step,
                                1.0 + distance * delay_step + move, rng, snr_db, True),
                       ant_en, 1, 16)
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


def test_preamble_snr():
    # sum A at or below sum E leaves no S/N, an empty odd half saturates it
    assert chest.preamble_snr(1000, 1000) is None
    assert chest.preamble_snr(0, 0) is None
    assert chest.preamble_snr(999, 1000) is None
    assert chest.preamble_snr(1, 0) == chest.S_SAT
    # 30 dB: S + N = 1001 N
    assert chest.preamble_snr(1001 << 20, 1 << 20) == (chest.log2_q10(1000 << 20)
                                                       - chest.log2_q10(1 << 20))
    assert abs(chest.preamble_snr(1001 << 20, 1 << 20) / 1024 - np.log2(1000)) < 0.02
    # the extremes of 48-bit sums stay within +-49,146
    top = (1 << 48) - 1
    assert chest.preamble_snr(top, 1) == 49135
    assert chest.preamble_snr(top, top - 1) == -49135


def test_gate_arithmetic():
    # one pair on one antenna: L2(1) = 11 each
    one = chest.log2_q10(1)
    gate = chest.seed_gate(chest.S_FLOOR, 1, 1, 0, 0)
    assert gate["seed_floor"] and gate["seed_significance"] == chest.S_FLOOR + 2 * one
    assert gate["seed_precision"] == chest.S_FLOOR + 2 * one

    # precision passes from Q_ABS on, and log2 d adds 2048 per step to it alone
    precise = chest.Q_ABS - 2 * one
    assert chest.seed_gate(precise, 1, 1, 0, 0)["seed_gate"]
    assert not chest.seed_gate(precise - 1, 1, 1, 0, 0)["seed_precise"]
    assert chest.seed_gate(precise - 4096, 1, 1, 0, 2)["seed_precise"]
    assert not chest.seed_gate(precise - 4097, 1, 1, 0, 2)["seed_precise"]
    assert not chest.seed_gate(precise - 4097, 1, 1, 0, 2)["seed_gate"]

    # an angle of 2^m adds 2 L2(2^m) to the significance, whatever its sign
    angle = 1 << 12
    needed = chest.Q_SIG - 2 * chest.log2_q10(angle) - 2 * one
    assert chest.seed_gate(needed, 1, 1, angle, 0)["seed_significant"]
    assert chest.seed_gate(needed, 1, 1, -angle, 0)["seed_significant"]
    assert not chest.seed_gate(needed - 1, 1, 1, angle, 0)["seed_significant"]
    assert chest.seed_gate(needed, 1, 1, angle, 0)["seed_gate"] == (needed >= chest.S_FLOOR)

    # below the floor neither rule takes the seed
    low = chest.seed_gate(chest.S_FLOOR - 1, 4095, 4, -(1 << 23), 2)
    assert not low["seed_floor"] and not low["seed_gate"]
    assert low["seed_significant"]

    # the pair term adds to both terms, and is near 0 for pairs of equal power:
    # |Sd| = 2^10 with the CORDIC gain against P = 2^11, within the table rounding
    assert not chest.seed_gate(precise, 1, 1, 0, 0, pair=-1)["seed_precise"]
    assert chest.seed_gate(precise - 5, 1, 1, 0, 0, pair=5)["seed_precise"]
    assert abs(chest.pair_term(round(1.6467603 * 2 ** 10), 0, 1 << 11)) <= 32
    assert chest.pair_term(round(1.6467603 * 2 ** 10), 0, 1 << 13) < -4000

    # L2 terms of the widest operands, and both sums within 18 bits
    assert chest.log2_q10(4095) == 12282 and chest.log2_q10(4) == 2059
    assert chest.log2_q10(1 << 23) == 23563
    high = chest.seed_gate(49146, 4095, 4, -(1 << 23), 2)
    assert high["seed_significance"] == 2 * 23563 + 12282 + 2059 + 49146 < 1 << 17
    assert chest.seed_gate(-49146, 0, 0, 0, 0)["seed_significance"] == -49146
    assert -(1 << 17) <= chest.S_FLOOR and max(chest.Q_SIG, chest.Q_ABS) < 1 << 17


def test_plausibility_bound():
    # noiseless drift of 1.2 samples per symbol: the gate passes, the bound drops the seed
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=2)
    out, model = seed_run(cfg, 2, 0.01, 1.2)
    assert out["seed_gate"] and not out["seed_plausible"]
    assert out["seed_snr"] == chest.S_SAT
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


def grid_points(cfg, stagger):
    """Grid points of a stagger phase other than subcarrier 0."""
    gsp = cfg.d // 3
    k = np.arange(-cfg.ku, cfg.ku + 1)
    return int(np.count_nonzero((k % gsp == 0) & ((k // gsp) % 3 == stagger) & (k != 0)))


def test_phase_gate_arithmetic():
    assert (chest.S_FLOOR_P, chest.Q_SIG_P, chest.Q_ABS_P) == (850, 49613, 14959)

    # precision from Q_ABS_P on, 2048 per step of log2 d
    one = chest.log2_q10(1)
    precise = chest.Q_ABS_P - 2 * one
    gate = chest.phase_seed_gate(precise, 1, 1, 0, 0)
    assert gate["seed_phase_precise"] and gate["seed_phase_gate"]
    assert gate["seed_phase_precision"] == chest.Q_ABS_P
    assert not chest.phase_seed_gate(precise - 1, 1, 1, 0, 0)["seed_phase_gate"]
    assert chest.phase_seed_gate(precise - 4096, 1, 1, 0, 2)["seed_phase_precise"]
    assert not chest.phase_seed_gate(precise - 4097, 1, 1, 0, 2)["seed_phase_gate"]

    # significance from Q_SIG_P on, whatever the sign of beta
    beta = 1 << 20
    needed = chest.Q_SIG_P - 2 * chest.log2_q10(beta) - 2 * one
    for sign in (1, -1):
        gate = chest.phase_seed_gate(needed, 1, 1, sign * beta, 0)
        assert gate["seed_phase_significant"] and gate["seed_phase_gate"]
        assert not chest.phase_seed_gate(needed - 1, 1, 1, sign * beta, 0)["seed_phase_gate"]
    # an angle above Q_SIG but below Q_SIG_P: the slope gate alone passes
    assert chest.Q_SIG < chest.Q_SIG_P
    sig = chest.seed_gate(needed - 1, 1, 1, beta, 0)
    assert sig["seed_floor"] and sig["seed_gate"]
    assert not chest.phase_seed_gate(needed - 1, 1, 1, beta, 0)["seed_phase_gate"]

    # the floor is not part of the gate itself
    assert chest.phase_seed_gate(chest.S_FLOOR_P - 1, 555, 4, 1 << 23, 2)["seed_phase_gate"]

    # widest operands: m of 555 at N 4,096 and D 6, |beta| of 2^23
    wide = Config(n=4096, l=1024, b=16, d=6, bits=10, k=2)
    assert max(grid_points(wide, stagger) for stagger in range(3)) == 555
    assert chest.log2_q10(555) == 9338
    high = chest.phase_seed_gate(49146, 555, 4, -(1 << 23), 2)
    assert high["seed_phase_significance"] == (2 * 23563 + chest.log2_q10(555) + 2059
                                               + 49146) < 1 << 17
    assert high["seed_phase_precision"] == chest.log2_q10(555) + 2059 + 49146 + 4096 < 1 << 17
    assert chest.phase_seed_gate(-49146, 0, 0, 0, 0)["seed_phase_significance"] == -49146
    assert max(chest.Q_SIG_P, chest.Q_ABS_P) < 1 << 17


@pytest.mark.parametrize("snr_db", [None, 30.0])
def test_common_phase_seed_without_drift(snr_db):
    # 0.03 rad of common phase per symbol and no drift at N 1,024 over d 1
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=2)
    out, model = seed_run(cfg, 2, 0.03, 0.0, snr_db=snr_db)
    radians = 2 * np.pi / TURN
    error = abs(out["seed_phase"] - rate_units(0.03)) * radians
    assert out["seed_points"] == grid_points(cfg, 1)
    assert out["seed_phase_kept"] and model.p_rate == out["seed_phase"] & chest.M32
    assert error <= (E_PHASE if snr_db is None else E_FLOOR), f"error {error:.4f} rad"
    if snr_db is None:
        # an empty odd half: the slope seed passes on its precision with a rate near 0
        assert out["seed_snr"] == chest.S_SAT and out["seed_precise"] and out["seed_kept"]
        assert not bad_seed(cfg, out["seed_rate"], 0.0)
    else:
        assert not out["seed_significant"] and not out["seed_precise"]
        assert not out["seed_kept"] and model.r_rate == 0


def test_phase_seed_worse_than_none():
    # no drift and no common phase, N 1,024: in each cell at most P_BAD of the
    # seeds may be taken and bad
    runs = 100
    misses = []
    for d, num_ant, snr_db in itertools.product((6, 24), (1, 4), (10.0, 20.0)):
        cfg = Config(n=1024, l=256, b=16, d=d, bits=10, k=2)
        taken = bad = 0
        for realization in range(runs):
            out, _ = seed_run(cfg, 2, 0.0, 0.0, num_ant=num_ant, snr_db=snr_db,
                              realization=3000 + realization)
            if out["seed_phase_kept"]:
                taken += 1
                bad += bad_phase_seed(out["seed_phase"], 0.0)
        if bad > P_BAD * runs:
            misses.append(f"D {d}, {num_ant} antennas, {snr_db:.0f} dB: {bad} of {taken}")
    assert not misses, "common-phase seeds taken and worse than none: " + "; ".join(misses)


def test_phase_seed_limit():
    # N 1,024 at 300 ppm over d 4: the slope seeds, the band-edge turn is beyond x_max
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=8)
    delay_step = 300e-6 * (cfg.n + cfg.l)
    out, model = seed_run(cfg, 5, 0.01, delay_step)
    slope = rate_units(2 * np.pi * delay_step / cfg.n)
    assert out["seed_kept"] and abs(out["seed_rate"] - slope) < 0.05 * slope
    x = 2 * np.pi * abs(out["seed_e"]) * cfg.ku / TURN
    assert x > chest.X_MAX and not out["seed_in_range"] and not out["seed_phase_kept"]
    # the common-phase gate itself passes, so the range test alone drops the seed
    assert out["seed_phase_gate"] and out["seed_floor"] and out["seed_plausible"]
    assert model.p_rate == 0 and model.r_rate == out["seed_rate"] & chest.M32


def test_phase_seed_limit_table():
    for code in range(5):
        n = 256 << code
        assert chest.PHASE_SEED_LIMIT[code] == chest.phase_seed_limit(chest.X_MAX, n)
    # c and U are sized for the largest limit
    assert chest.PHASE_SEED_LIMIT[0] < 1 << 22
    assert (chest.PHASE_SEED_LIMIT[0] * chest.TWO_PI_Q13 >> 16) < 1 << 21
    # a slope change within E(N) always lies within the plausibility bound
    for code in range(5):
        assert chest.PHASE_SEED_LIMIT[code] < chest.rate_bound(8 + code)


def bad_seed(cfg, rate, true_rate):
    """A seed worse than none: beyond the turn zero rates leave plus E_FLOOR."""
    return band_edge_error(cfg, rate, true_rate) > band_edge_error(cfg, 0, true_rate) + E_FLOOR


def bad_phase_seed(rate, true_rate):
    """A common-phase seed worse than none, by the same rule as a slope seed."""
    radians = 2 * np.pi / TURN
    return abs(rate - true_rate) * radians > abs(true_rate) * radians + E_FLOOR


@pytest.mark.parametrize("num_ant", [1, 2])
def test_noisy_seed_without_drift(num_ant):
    # 5 dB tracking-only symbols and preambles without drift are dropped
    cfg = Config(n=1024, l=128, b=16, d=24, bits=4, k=2)
    runs = 50
    taken = bad = phase_taken = phase_bad = 0
    for realization in range(runs):
        out, model = seed_run(cfg, 2, 0.0, 0.0, num_ant=num_ant, snr_db=5.0,
                              realization=1000 + realization)
        if out["seed_kept"]:
            taken += 1
            bad += bad_seed(cfg, out["seed_rate"], 0.0)
        else:
            assert model.r_rate == 0
        if out["seed_phase_kept"]:
            phase_taken += 1
            phase_bad += bad_phase_seed(out["seed_phase"], 0.0)
        else:
            assert model.p_rate == 0
    assert bad <= P_BAD * runs, f"{bad} of {taken} taken seeds worse than none"
    assert phase_bad <= P_BAD * runs, \
        f"{phase_bad} of {phase_taken} taken common-phase seeds worse than none"


def test_significance_takes_a_large_seed():
    # 400 ppm at N 256 on four antennas at 25 dB: large against its noise. The
    # seed error is about 4 % rms here, so the error is judged over eight
    # realizations, each within three times that.
    cfg = Config(n=256, l=32, b=8, d=6, bits=10, k=8)
    step = 400e-6 * (cfg.n + cfg.l)
    slope = rate_units(2 * np.pi * step / cfg.n)
    errors = []
    for realization in range(5, 13):
        out, model = seed_run(cfg, 8, 0.01, step, num_ant=4, snr_db=25.0,
                              realization=realization)
        assert out["seed_significant"] and out["seed_kept"]
        assert out["seed_significance"] == (2 * chest.log2_q10(abs(out["seed_angle"]))
                                            + chest.log2_q10(out["seed_pairs"])
                                            + chest.log2_q10(4) + out["seed_snr"]
                                            + out["seed_pair_term"])
        assert model.r_rate == out["seed_rate"] & chest.M32
        errors.append((out["seed_rate"] - slope) / slope)
    assert np.sqrt(np.mean(np.square(errors))) < 0.05 and max(np.abs(errors)) < 0.12, errors


def test_precision_takes_a_small_seed():
    # 5 ppm at N 256 on four antennas at 40 dB: small but precise
    cfg = Config(n=256, l=32, b=8, d=6, bits=10, k=8)
    step = 5e-6 * (cfg.n + cfg.l)
    out, model = seed_run(cfg, 8, 0.0, step, num_ant=4, snr_db=40.0)
    slope = rate_units(2 * np.pi * step / cfg.n)
    assert out["seed_precise"] and out["seed_kept"]
    # d 1 at N 256, D 6: the seed lag is 4 lambda, f' = 2
    assert out["seed_lag"] == 4 * cfg.d << 2
    assert out["seed_precision"] == (chest.log2_q10(out["seed_pairs"]) + chest.log2_q10(4)
                                     + out["seed_snr"] + out["seed_pair_term"] + 2 * 2048)
    assert not bad_seed(cfg, out["seed_rate"], slope)
    assert model.r_rate == out["seed_rate"] & chest.M32


@pytest.mark.parametrize("snr_db", [0.0, -3.0, -40.0])
def test_floor_drops_a_seed(snr_db):
    # 200 ppm at N 1,024 over d 4 on four antennas: noise at or above the signal
    cfg = Config(n=1024, l=256, b=16, d=6, bits=10, k=8)
    step = 200e-6 * (cfg.n + cfg.l)
    out, model = seed_run(cfg, 5, 0.01, step, num_ant=4, snr_db=snr_db)
    assert out["seed_snr"] is None or out["seed_snr"] < chest.S_FLOOR
    assert not out["seed_floor"] and not out["seed_kept"] and not out["seed_phase_kept"]
    assert model.r_rate == 0 and model.p_rate == 0


def float_seed(cfg, train_sym, phase_step, delay_step, move=0, gap=0, pre_cfg=None, seq=None,
               snr_db=None, gates=None):
    """Float chain over preamble, tracking-only symbol and the next preamble.

    With seq given, the symbols carry numbers from it on, and gap adds to
    the number of the second preamble.
    """
    rng = np.random.default_rng(5)
    gains = rng.uniform(0.5, 1.0, 2) * np.exp(2j * np.pi * rng.uniform(size=2))
    grid = rx_float.TrackingGrid(1, gates=gates)
    pre_cfg = pre_cfg or cfg
    distance = cfg.k + 1 - train_sym

    def spectra(config, phase, delay, preamble):
        r = spectrum(config, gains, phase, delay, rng, snr_db, preamble)
        return (r[:, :, 0] + 1j * r[:, :, 1]).T

    def number(step):
        if seq is None:
            return None
        grid.sequence(seq + step)
        return seq + step

    grid.preamble(cfg, spectra(cfg, 0.3, 1.0, True), 0, False, number(0), cfg.l_code)
    grid.train(cfg, train_sym, spectra(cfg, 0.3, 1.0, False), distance, False, 0, number(1),
               cfg.l_code)
    for j in range(1, distance):
        grid.train(cfg, train_sym + j, spectra(cfg, 0.3, 1.0, False), distance - j, True, 0,
                   number(1 + j), cfg.l_code)
    grid.preamble(pre_cfg, spectra(pre_cfg, 0.3 + distance * phase_step,
                                   1.0 + distance * delay_step + move, True),
                  move, False, number(1 + distance + gap), pre_cfg.l_code)
    return grid


@pytest.mark.parametrize("move", [0, 2])
def test_float_chain_seeds_both_rates(move):
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=2)
    grid = float_seed(cfg, 1, 0.017, 0.008, move)
    assert abs(grid.rate_r - 2 * np.pi * 0.008 / cfg.n) < 0.02 * 2 * np.pi * 0.008 / cfg.n
    assert abs(grid.rate_p - 0.017) < 1e-4


def test_float_chain_seeds_over_the_whole_range():
    # 400 ppm at N 256 over d 1, and 300 ppm at N 1,024 over d 4 beyond x_max
    cfg = Config(n=256, l=32, b=8, d=6, bits=10, k=8)
    step = 400e-6 * (cfg.n + cfg.l)
    grid = float_seed(cfg, 8, 0.01, step, seq=10)
    ideal = 2 * np.pi * step / cfg.n
    assert abs(grid.rate_r - ideal) < 0.02 * ideal and abs(grid.rate_p - 0.01) < E_PHASE
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=8)
    step = 300e-6 * (cfg.n + cfg.l)
    grid = float_seed(cfg, 5, 0.01, step, seq=10)
    ideal = 2 * np.pi * step / cfg.n
    assert 4 * ideal * cfg.ku > chest.X_MAX
    assert abs(grid.rate_r - ideal) < 0.02 * ideal and grid.rate_p == 0.0
    # 1.2 samples per symbol lies beyond the plausibility bound
    grid = float_seed(cfg, 8, 0.01, 1.2, seq=10)
    assert grid.rate_r == 0.0 and grid.rate_p == 0.0 and grid.seed_r is not None


def test_float_chain_record_rules():
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=4)
    step = 50e-6 * 1280
    ideal = 2 * np.pi * step / cfg.n
    grid = float_seed(cfg, 3, 0.01, step, seq=0xFFFE)
    assert abs(grid.rate_r - ideal) < 0.02 * ideal
    # a preamble one number late, an L change, and an aborted tracking-only symbol's
    # numbers skipped
    for options in (dict(gap=1), dict(pre_cfg=cfg.with_changes(l=64)), dict(gap=-1)):
        grid = float_seed(cfg, 3, 0.01, step, seq=100, **options)
        assert grid.seed_r is None and grid.rate_r == 0.0 and grid.rate_p == 0.0


def test_float_chain_takes_noisy_seeds():
    # no S/N gate: a 5 dB seed without drift is taken as measured
    cfg = Config(n=1024, l=128, b=16, d=24, bits=4, k=2)
    grid = float_seed(cfg, 2, 0.0, 0.0, seq=0, snr_db=5.0)
    assert grid.seed_r is not None and grid.rate_r == grid.seed_r != 0.0


def test_float_chain_takes_the_gate_decisions():
    # the seeding preamble is number 3 (record at 1, distance 2)
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=2)
    free = float_seed(cfg, 1, 0.017, 0.008, seq=0)
    assert free.rate_r != 0.0 and free.rate_p != 0.0
    for slope, phase in itertools.product((False, True), repeat=2):
        grid = float_seed(cfg, 1, 0.017, 0.008, seq=0, gates={3: (slope, phase)})
        assert grid.seed_r == free.seed_r and grid.seed_p == free.seed_p
        assert grid.rate_r == (free.rate_r if slope else 0.0)
        assert grid.rate_p == (free.rate_p if phase else 0.0)
    # a preamble the estimator did not seed takes neither rate
    grid = float_seed(cfg, 1, 0.017, 0.008, seq=0, gates={})
    assert grid.rate_r == 0.0 and grid.rate_p == 0.0


def test_float_chain_restarts_rates_after_a_break():
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=10)
    rng = np.random.default_rng(9)
    gains = rng.uniform(0.5, 1.0, 2) * np.exp(2j * np.pi * rng.uniform(size=2))

    def spectra(phase, delay, preamble=False):
        r = spectrum(cfg, gains, phase, delay, preamble=preamble)
        return (r[:, :, 0] + 1j * r[:, :, 1]).T

    for gap, lock_first, restart in ((1, False, False), (2, False, True), (1, True, True)):
        grid = rx_float.TrackingGrid(1)
        grid.sequence(0)
        grid.preamble(cfg, spectra(0.3, 1.0, True), seq=0, l_code=cfg.l_code)
        delay = 1.0
        for j in range(1, cfg.k + 1):
            delay += 0.01
            grid.sequence(j)
            grid.symbol(j, spectra(0.3 + 0.01 * j, delay), 0)
        rates = (grid.rate_r, grid.rate_p)
        assert abs(rates[0]) > 0.3 * 2 * np.pi * 0.01 / cfg.n
        seq = cfg.k + gap
        grid.sequence(seq, lock_first)
        grid.preamble(cfg, spectra(0.3, delay, True), seq=seq, l_code=cfg.l_code)
        assert (grid.rate_r, grid.rate_p) == ((0.0, 0.0) if restart else rates)


def test_float_chain_start_rates():
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=4)
    rng = np.random.default_rng(11)
    gains = rng.uniform(0.5, 1.0, 2) * np.exp(2j * np.pi * rng.uniform(size=2))
    step_r = 2 * np.pi * 0.01 / cfg.n
    step_p = 0.01

    def spectra(j, preamble=False):
        r = spectrum(cfg, gains, 0.3 + step_p * j, 1.0 + 0.01 * j, preamble=preamble)
        return (r[:, :, 0] + 1j * r[:, :, 1]).T

    # slope error after the first data symbol, from zero and from the drift
    errors = {}
    for start in (None, (step_r, step_p)):
        grid = rx_float.TrackingGrid(1, start)
        grid.preamble(cfg, spectra(0, True))
        assert (grid.rate_r, grid.rate_p) == (start or (0.0, 0.0))
        grid.symbol(1, spectra(1), 0)
        errors[start is None] = abs(grid.post_r - 2 * np.pi * 1.01 / cfg.n)
    assert errors[True] > 0.5 * step_r
    assert errors[False] < 0.05 * step_r

    # given rates take the place of a seed at a restart
    for start in (None, (0.0, 0.0)):
        grid = rx_float.TrackingGrid(1, start)
        grid.sequence(0)
        grid.preamble(cfg, spectra(0, True), seq=0, l_code=cfg.l_code)
        grid.sequence(1)
        grid.train(cfg, cfg.k, spectra(1), 1, False, 0, 1, cfg.l_code)
        grid.sequence(2, lock_first=True)
        grid.preamble(cfg, spectra(2, True), seq=2, l_code=cfg.l_code)
        assert grid.seed_r is not None
        if start is None:
            assert abs(grid.rate_r - step_r) < 0.02 * step_r
        else:
            assert (grid.rate_r, grid.rate_p) == start


# -----------------------------------------------------------------------------
# Rates across a sequence break
# -----------------------------------------------------------------------------


def learned_rates(cfg, delay_step, phase_step, seq0=0):
    """Preamble and one frame of data symbols that teach the trackers a drift.

    Returns the model, the last sequence number, the channel and the
    state of the drift after the frame.
    """
    rng = np.random.default_rng(7)
    gains = rng.uniform(0.5, 1.0, 2) * np.exp(2j * np.pi * rng.uniform(size=2))
    model = chest.Chest(2, 12)
    seq, delay, phase = seq0, 1.0, 0.3
    model.symbol(descriptor(cfg, seq, 0), spectrum(cfg, gains, phase, delay, preamble=True),
                 3, 1, 16)
    for j in range(1, cfg.k + 1):
        seq += 1
        delay += delay_step
        phase += phase_step
        model.symbol(descriptor(cfg, seq, j), spectrum(cfg, gains, phase, delay), 3, 1, 16)
    return model, seq, (gains, phase, delay)


def next_preamble(cfg, model, seq, channel, flags=0):
    gains, phase, delay = channel
    return model.symbol(descriptor(cfg, seq, 0, flags=flags),
                        spectrum(cfg, gains, phase, delay, preamble=True), 3, 1, 16)


def test_rates_survive_consecutive_symbols():
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=10)
    model, seq, channel = learned_rates(cfg, 50e-6 * 1280, 0.01)
    rates = (model.r_rate, model.p_rate)
    assert rates[0] != 0 and rates[1] != 0
    next_preamble(cfg, model, seq + 1, channel)
    assert (model.r_rate, model.p_rate) == rates
    # the numbers wrap modulo 2^16 without a break
    model, seq, channel = learned_rates(cfg, 50e-6 * 1280, 0.01, seq0=0xFFFA)
    rates = (model.r_rate, model.p_rate)
    next_preamble(cfg, model, seq + 1, channel)
    assert (model.r_rate, model.p_rate) == rates


@pytest.mark.parametrize("gap,flags", [(2, 0), (0, 0), (0x100, 0),
                                       (1, 1 << chest.FLAG_LOCK_FIRST)])
def test_rates_restart_after_a_break(gap, flags):
    # a gap, a repeated number, a jump, and the lock flag on the preamble itself
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=10)
    model, seq, channel = learned_rates(cfg, 50e-6 * 1280, 0.01)
    assert model.r_rate != 0 and model.p_rate != 0
    out = next_preamble(cfg, model, seq + gap, channel, flags)
    assert "seed_rate" not in out
    assert model.r_rate == 0 and model.p_rate == 0


def test_break_takes_effect_at_the_preamble():
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=10)
    model, seq, (gains, phase, delay) = learned_rates(cfg, 50e-6 * 1280, 0.01)
    rates = (model.r_rate, model.p_rate)
    post = (model.r_post, model.p_post)

    # a data symbol with the lock flag still predicts with the learned rates
    out = model.symbol(descriptor(cfg, seq + 1, 1, flags=1 << chest.FLAG_LOCK_FIRST),
                       spectrum(cfg, gains, phase, delay), 3, 1, 16)
    assert out["r_pred"] == (post[0] + rates[0]) & chest.M32
    assert out["p_pred"] == (post[1] + rates[1]) & chest.M32
    assert model.r_rate != 0

    # and the break holds through consecutive symbols up to the preamble
    model.symbol(descriptor(cfg, seq + 2, 2), spectrum(cfg, gains, phase, delay), 3, 1, 16)
    next_preamble(cfg, model, seq + 3, (gains, phase, delay))
    assert model.r_rate == 0 and model.p_rate == 0

    # one preamble clears the break
    model, seq, channel = learned_rates(cfg, 50e-6 * 1280, 0.01)
    next_preamble(cfg, model, seq + 5, channel)
    model.r_rate, model.p_rate = rates
    next_preamble(cfg, model, seq + 6, channel)
    assert (model.r_rate, model.p_rate) == rates


def test_every_kind_of_symbol_counts():
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=10)
    train = 1 << chest.FLAG_TRAIN
    aborted = train | 1 << chest.FLAG_ABORT
    foreign = Config(n=512, l=128, b=16, d=12, bits=10, k=10)
    # symbol kind, flags, size: the break sits on that symbol
    for flags, size in ((train, cfg), (aborted, cfg), (1 << chest.FLAG_ABORT, cfg),
                        (0, foreign)):
        model, seq, (gains, phase, delay) = learned_rates(cfg, 50e-6 * 1280, 0.01)
        rates = (model.r_rate, model.p_rate)
        model.symbol(descriptor(size, seq + 1, 3, flags=flags),
                     spectrum(size, gains, phase, delay), 3, 1, 16)
        next_preamble(cfg, model, seq + 2, (gains, phase, delay))
        assert (model.r_rate, model.p_rate) == rates
        model, seq, (gains, phase, delay) = learned_rates(cfg, 50e-6 * 1280, 0.01)
        model.symbol(descriptor(size, seq + 1, 3, flags=flags | 1 << chest.FLAG_LOCK_FIRST),
                     spectrum(size, gains, phase, delay), 3, 1, 16)
        next_preamble(cfg, model, seq + 2, (gains, phase, delay))
        assert model.r_rate == 0 and model.p_rate == 0


def test_first_symbol_after_reset_breaks():
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=10)
    model, seq, channel = learned_rates(cfg, 50e-6 * 1280, 0.01)
    assert model.seq_last == seq and not model.seq_break
    model.reset()
    assert model.seq_last is None
    next_preamble(cfg, model, seq + 1, channel)
    assert not model.seq_break and model.r_rate == 0


@pytest.mark.parametrize("gap", [1, 2])
def test_seed_after_a_break(gap):
    # learned rates, then a tracking-only symbol with the lock flag: a seed
    # replaces the restart, and a record voided by a gap leaves both rates at zero
    cfg = Config(n=1024, l=256, b=16, d=12, bits=10, k=10)
    model, seq, (gains, phase, delay) = learned_rates(cfg, 50e-6 * 1280, 0.01)
    assert model.r_rate != 0 and model.p_rate != 0
    flags = 1 << chest.FLAG_TRAIN | 1 << chest.FLAG_LOCK_FIRST
    model.symbol(descriptor(cfg, seq + 1, cfg.k, flags=flags),
                 spectrum(cfg, gains, phase, delay), 3, 1, 16)
    delay_step = 20e-6 * 1280
    out = next_preamble(cfg, model, seq + 1 + gap, (gains, phase + 0.01, delay + delay_step))
    slope = rate_units(2 * np.pi * delay_step / cfg.n)
    if gap == 1:
        assert out["seed_kept"] and out["seed_phase_kept"]
        assert abs(out["seed_rate"] - slope) < 0.02 * slope
        assert model.r_rate == out["seed_rate"] & chest.M32
        assert model.p_rate == out["seed_phase"] & chest.M32
    else:
        assert "seed_rate" not in out and model.r_rate == 0 and model.p_rate == 0
