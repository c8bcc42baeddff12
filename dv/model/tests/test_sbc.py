# =============================================================================
# test_sbc.py : correlator model rules
# =============================================================================

import pathlib
import sys
from fractions import Fraction

import numpy as np

from vzmodel import sbc

N, L, B = 1024, 256, 16
THRESH = 58982


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def stream(rng, symbols, delays, gains_db, snr_db, silent_from=None, lead=256, l=L):
    """One antenna of OFDM symbols through a static channel, 2^11 rms."""
    parts = []
    for _ in range(symbols):
        spec = np.zeros(N, complex)
        used = np.r_[1:400, N - 399:N]
        spec[used] = rng.choice([-1, 1], used.size) + 1j * rng.choice([-1, 1], used.size)
        body = np.fft.ifft(spec)
        body /= np.sqrt(np.mean(np.abs(body) ** 2))
        parts.append(np.r_[body[-l:], body])
    tx = np.concatenate([np.zeros(lead)] + parts + [np.zeros(N + 64)])
    if silent_from is not None:
        tx[silent_from:] = 0

    h = np.zeros(max(delays) + 1, complex)
    h[delays] = 10 ** (np.asarray(gains_db) / 20) * np.exp(1j * np.arange(len(delays)))
    h /= np.sqrt(np.sum(np.abs(h) ** 2))
    rx = np.convolve(tx, h)[:tx.size]
    sigma = np.sqrt(10 ** (-snr_db / 10) / 2)
    rx = (rx + sigma * (rng.normal(size=rx.size) + 1j * rng.normal(size=rx.size))) * 2 ** 11
    i = np.rint(rx.real).astype(np.int64).reshape(-1, 1)
    q = np.rint(rx.imag).astype(np.int64).reshape(-1, 1)
    prefix = [lead + s * (N + l) for s in range(symbols)]
    return (i, q, 0), prefix


def regions(prefix, l=L):
    return [sbc.Region(start=p - 2 * B, end=p + l + 2 * B, sched=p, ncode=2,
                       lcode=l // 8, bcode=1, seq=s) for s, p in enumerate(prefix)]


def estimates(st, prefix, avg=4):
    unit = sbc.Sbc(1, 11)
    return [unit.region(st, r, THRESH, avg, 1) for r in regions(prefix)]


def triple(rho, power=1 << 24):
    return (int(rho * power), 0, power, power)


# -----------------------------------------------------------------------------
# ISI end
# -----------------------------------------------------------------------------
def test_lone_position_not_confirmed():
    # position 2 passes alone, position 5 passes with its neighbourhood
    rhos = [0.90, 0.93, 0.96, 0.93, 0.93, 0.99, 0.99, 0.99]
    sums = [triple(r) for r in rhos]
    assert sbc.passes(sums[2], THRESH)
    assert sbc.confirmed_crossing(sums, THRESH) == 5


def test_guard_keeps_abrupt_end():
    # the neighbour across the step lies below the guard level and is replaced,
    # so the first position after the step is confirmed
    rhos = [0.60, 0.60, 0.85, 0.99, 0.99, 0.99]
    sums = [triple(r) for r in rhos]
    assert not sbc.near(sums[2], THRESH)
    plain = tuple(a + b + c for a, b, c in zip(*sums[2:5]))
    assert not sbc.passes(plain, THRESH)
    assert sbc.confirmed_crossing(sums, THRESH) == 3


def test_no_confirmed_position():
    assert sbc.confirmed_crossing([triple(0.99)] * 2, THRESH) == 2
    assert sbc.confirmed_crossing([triple(0.9)] * 5, THRESH) == 5


def test_worked_case():
    rng = np.random.default_rng(7)
    st, prefix = stream(rng, 8, [0, 64, 128], [0, -3, -3], 30)
    # the four-symbol average is full from the fourth symbol on
    for e in estimates(st, prefix)[3:]:
        assert not e.noisi and e.isi == 128 and e.end == 256


def test_estimate_bounds():
    rng = np.random.default_rng(41)
    for snr in (5, 15, 30):
        delays = sorted(rng.choice(np.arange(1, 200), 3, replace=False))
        st, prefix = stream(rng, 6, [0] + delays, [0, -4, -8, -12], snr)
        for e in estimates(st, prefix):
            assert e.isi <= e.end - B or (e.noisi and e.isi == e.end == L)
            assert e.noisi or e.isi >= e.crossing


# -----------------------------------------------------------------------------
# CFO energy floor
# -----------------------------------------------------------------------------
def test_cfo_floor_at_signal_loss():
    rng = np.random.default_rng(43)
    symbols = 8
    _, prefix = stream(rng, symbols, [0, 9], [0, -6], 25)
    # the signal stops at the prefix start of symbol 6, noise goes on
    st, prefix = stream(rng, symbols, [0, 9], [0, -6], 25, silent_from=prefix[6])
    ests = estimates(st, prefix)
    assert all(e.cfo_ok for e in ests[:6])
    # both samples of every pair of symbol 6 are silent, and the average of
    # three earlier symbols still passes the threshold
    assert not ests[6].noisi and not ests[6].cfo_ok
    assert not ests[7].cfo_ok


# -----------------------------------------------------------------------------
# Relative threshold test
# -----------------------------------------------------------------------------
def exact_relative(num, den, level, ref):
    """num'/den' >= level/2^16 · Nr/Dr on the reduced values, as fractions."""
    def value(u):
        m, x = sbc.leading_one(u)
        return Fraction(m) * Fraction(2) ** x
    (nr, xnr), (dr, xdr) = ref
    ref_value = Fraction(nr) * Fraction(2) ** xnr / (Fraction(dr) * Fraction(2) ** xdr)
    return den > 0 and value(num) * 2 ** 16 >= level * ref_value * value(den)


def test_relative_against_fractions():
    rng = np.random.default_rng(3)
    checked = 0
    for _ in range(4000):
        den = int(rng.integers(1, 1 << 30))
        num = int(min(den * 2 * rng.random(), (1 << 31) - 1)) >> int(rng.integers(0, 20))
        ref = (sbc.leading_one(int(rng.integers(1, 1 << 31))),
               sbc.leading_one(int(rng.integers(1, 1 << 30))))
        level = int(rng.integers(-65536, 65536))
        assert sbc.test_level(num, den, level, ref) == exact_relative(num, den, level, ref)
        checked += 1
    # values on either side of the boundary: rho^2 = 0.45, reference 0.5, level 0.9
    ref = (sbc.leading_one(1 << 20), sbc.leading_one(1 << 21))
    assert sbc.test_level(45 << 10, 100 << 10, 58982, ref) == exact_relative(
        45 << 10, 100 << 10, 58982, ref)
    assert sbc.test_level(45 << 10, 100 << 10, 58982 - 1, ref)
    assert not sbc.test_level(44 << 10, 100 << 10, 58982, ref)
    assert not sbc.test_level(0, 0, -5, ref)
    assert checked == 4000


def test_relative_scales_with_reference():
    # rho^2 0.6 passes T^2 0.9 against a reference of 0.64, not against 0.81
    low = (sbc.leading_one(64), sbc.leading_one(100))
    high = (sbc.leading_one(81), sbc.leading_one(100))
    value = triple(0.6 ** 0.5)
    assert sbc.passes(value, THRESH, low)
    assert not sbc.passes(value, THRESH, high)
    assert not sbc.passes(value, THRESH)


def test_reference_floor():
    assert sbc.below_floor((sbc.leading_one(24), sbc.leading_one(100)))
    assert not sbc.below_floor((sbc.leading_one(25), sbc.leading_one(100)))
    assert not sbc.below_floor((sbc.leading_one(1), sbc.leading_one(4)))


def regions_mode(st, prefix, mode, thresh, ref=None, avg=4, l=L):
    unit = sbc.Sbc(1, 11)
    unit.take_reference(ref)
    return [unit.region(st, r, thresh, avg, 1, mode) for r in regions(prefix, l)], unit


def plateau(snr_db):
    """Squared coefficient of an ISI-free correlation at snr_db, as a reference."""
    g = 10 ** (snr_db / 10)
    return sbc.leading_one(int((g / (1 + g)) ** 2 * 2 ** 30)), sbc.leading_one(1 << 30)


def test_no_reference_takes_absolute_test():
    rng = np.random.default_rng(51)
    st, prefix = stream(rng, 6, [0, 30], [0, -3], 15)
    rel, unit = regions_mode(st, prefix, 1, THRESH)
    ab, _ = regions_mode(st, prefix, 0, THRESH)
    # the same positions pass, and the ISI end lies from o(k) to o(k + 1)
    for r, a in zip(rel, ab):
        assert r.key()[:3] + r.key()[4:] == a.key()[:3] + a.key()[4:]
        assert a.isi <= r.isi <= a.isi + B // 2
    assert any(r.isi != a.isi for r, a in zip(rel, ab))
    assert unit.ref is None


def test_reference_held_until_reset():
    rng = np.random.default_rng(53)
    st, prefix = stream(rng, 5, [0, 20], [0, -3], 20)
    rgns = regions(prefix)
    unit = sbc.Sbc(1, 11)
    ref = plateau(20)
    unit.take_reference(ref)
    # estimates in either mode leave the reference as it was taken
    for r, mode in zip(rgns[:4], (1, 0, 1, 1)):
        e = unit.region(st, r, THRESH, 4, 1, mode)
        assert e.ref == ref and unit.ref == ref
    unit.reset()
    assert unit.ref is None and unit.key is None


def test_floor_gives_noisi():
    rng = np.random.default_rng(55)
    st, prefix = stream(rng, 4, [0, 10], [0, -3], 15)
    rgns = regions(prefix)
    unit = sbc.Sbc(1, 11)
    low = (sbc.leading_one(24), sbc.leading_one(100))
    unit.take_reference(low)
    # every position passes at level 0, but the reference lies below the floor
    e = unit.region(st, rgns[0], 0, 1, 1, 1)
    assert e.noisi and e.isi == e.end == L and not e.cfo_ok
    e = unit.region(st, rgns[1], 0, 1, 1, 0)
    assert not e.noisi
    unit.take_reference((sbc.leading_one(25), sbc.leading_one(100)))
    e = unit.region(st, rgns[2], 0, 1, 1, 1)
    assert not e.noisi


def test_guard_level_is_relative():
    # rho^2 0.72 against a reference of 0.8 is 0.9 relative: at or above the
    # guard level 2·0.9 - 1 = 0.8 relative, below it in absolute terms
    ref = (sbc.leading_one(80), sbc.leading_one(100))
    value = triple(0.72 ** 0.5)
    assert sbc.near(value, THRESH, ref)
    assert not sbc.near(value, THRESH)


def test_relative_finds_plateau_at_5db():
    rng = np.random.default_rng(57)
    st, prefix = stream(rng, 10, [0, 9, 18, 27], [0, -3, -6, -9], 5)
    ab, _ = regions_mode(st, prefix, 0, 49152)
    rel, _ = regions_mode(st, prefix, 1, 49152, plateau(5))
    assert all(e.noisi for e in ab[3:])
    assert not any(e.noisi for e in rel[3:])


def test_isi_over_whole_prefix_is_noisi():
    # paths at 0 and 96 (-6 dB) with L 64: no position is free of ISI
    rng = np.random.default_rng(59)
    st, prefix = stream(rng, 8, [0, 96], [0, -6], 30, l=64)
    rel, _ = regions_mode(st, prefix, 1, THRESH, plateau(30), l=64)
    assert all(e.noisi and e.isi == e.end == 64 for e in rel)


def test_preamble_reference():
    sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "unit" / "acq"))
    import acq_model
    rng = np.random.default_rng(61)
    n, l = 1024, 256
    for snr_db in (5, 15, 30):
        i, q, _ = acq_model.make_stream(n, l, 0, 1, 400, rng, snr_db, 0.0, 1, tail=n)
        ref = acq_model.search_reference(i, q, n, 0x4000)
        (nr, xnr), (dr, xdr) = ref
        value = nr * 2.0 ** xnr / (dr * 2.0 ** xdr)
        expect = (10 ** (snr_db / 10) / (1 + 10 ** (snr_db / 10))) ** 2
        # largest of the plateau's groups, each an average over N/2 groups
        assert expect - 0.01 < value < expect + 0.04, (snr_db, value, expect)
    # the earliest group wins a tie, and the largest ratio is taken exactly
    prm = np.array([3, 4, 4, 5])
    pim = np.array([0, 0, 0, 0])
    rm = np.array([4, 5, 5, 7])
    pair = acq_model.plateau_reference(prm, pim, rm, np.ones(4, dtype=bool))
    assert pair == (acq_model.leading_one(16), acq_model.leading_one(25))
    assert acq_model.plateau_reference(prm, pim, np.zeros(4, dtype=int), np.ones(4, bool)) is None


# -----------------------------------------------------------------------------
# ISI end of the relative mode
# -----------------------------------------------------------------------------
def test_isi_end_blends():
    # rho^2 0.5, 0.8 and 0.96: the blends of positions 1 and 2 at 3/4, 1/2 and
    # 1/4 of position 1 reach rho 0.82, 0.87 and 0.93 (rho^2 0.67, 0.76, 0.86)
    ref = (sbc.leading_one(1), sbc.leading_one(1))
    sums = [triple(r ** 0.5) for r in (0.3, 0.5, 0.96, 0.97, 0.97)]
    offsets = [-32 + 8 * j for j in range(5)]
    level = int(0.80 * 65536)
    assert sbc.confirmed_crossing(sums, level, ref) == 2
    assert sbc.blend_step(sums, 2, level, ref) == 3
    assert sbc.isi_end(sums, offsets, 16, 2, 4, level, ref) == offsets[2] + 3 * 2
    assert sbc.blend_step(sums, 2, int(0.70 * 65536), ref) == 2
    assert sbc.blend_step(sums, 2, int(0.95 * 65536), ref) == 4
    assert sbc.isi_end(sums, offsets, 16, 2, 4, int(0.95 * 65536), ref) == offsets[3]
    # no confirmed position before the last one above the threshold
    assert sbc.isi_end(sums, offsets, 16, 4, 4, level, ref) == offsets[4]
    assert sbc.isi_end(sums, offsets, 16, 5, 3, level, ref) == offsets[3]


def test_isi_end_within_its_step():
    rng = np.random.default_rng(63)
    st, prefix = stream(rng, 10, [0, 9, 30, 52], [0, -3, -7, -12], 15)
    unit = sbc.Sbc(1, 11)
    unit.take_reference(plateau(15))
    for r in regions(prefix):
        e = unit.region(st, r, 61604, 4, 1, 1)
        k = sbc.confirmed_crossing(e.sums, 61604, unit.ref)
        last = max(j for j, s in enumerate(e.sums) if sbc.passes(s, 61604, unit.ref))
        if k < last:
            assert e.offsets[k] < e.isi <= e.offsets[k + 1] and (e.isi - e.offsets[k]) % 2 == 0
        else:
            assert e.isi == e.offsets[last]
        assert e.isi <= e.end - B


def test_run_end_limited_in_mode_1():
    # N 256, L 32, B 8: positions 2 to 5 and 11 pass, position 2 is confirmed,
    # and position 11 lies 36 samples after it, beyond L - B/2 = 28
    rgn = sbc.Region(start=0, end=56, sched=0, ncode=0, lcode=4, bcode=0)
    rhos = [0.5, 0.5, 0.99, 0.99, 0.99, 0.99, 0.5, 0.5, 0.5, 0.5, 0.5, 0.99, 0.5]
    sums = [(int(r * (1 << 24)), 1 << 20, 1 << 24, 1 << 24) for r in rhos]
    unit = sbc.Sbc(1, 8)
    unit.take_reference((sbc.leading_one(1), sbc.leading_one(1)))
    assert sbc.confirmed_crossing(sums, THRESH, unit.ref) == 2
    rel = unit.evaluate(rgn, sums, sums, THRESH, 1, 1)
    ab = unit.evaluate(rgn, sums, sums, THRESH, 1, 0)
    assert rel.end == 5 * 4 + 8 and ab.end == 11 * 4 + 8
    assert rel.offsets[2] < rel.isi <= rel.offsets[3]
    assert ab.isi == rel.offsets[2]

    # the CFO sum and the energy floor still run to the last position
    cfo = sum(s[0] for s in sums[2:12]), sum(s[1] for s in sums[2:12])
    assert rel.cfo_sum == ab.cfo_sum == cfo
    assert rel.energy == ab.energy == (sum(s[3] for s in sums[2:12]),) * 2

    # a position exactly L - B/2 after the confirmed one ends the run
    sums[9], sums[11] = sums[11], sums[9]
    assert unit.evaluate(rgn, sums, sums, THRESH, 1, 1).end == 9 * 4 + 8
