# =============================================================================
# test_sbc.py : correlator model rules
# =============================================================================

import numpy as np

from vzmodel import sbc

N, L, B = 1024, 256, 16
THRESH = 58982


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def stream(rng, symbols, delays, gains_db, snr_db, silent_from=None, lead=256):
    """One antenna of OFDM symbols through a static channel, 2^11 rms."""
    parts = []
    for _ in range(symbols):
        spec = np.zeros(N, complex)
        used = np.r_[1:400, N - 399:N]
        spec[used] = rng.choice([-1, 1], used.size) + 1j * rng.choice([-1, 1], used.size)
        body = np.fft.ifft(spec)
        body /= np.sqrt(np.mean(np.abs(body) ** 2))
        parts.append(np.r_[body[-L:], body])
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
    prefix = [lead + s * (N + L) for s in range(symbols)]
    return (i, q, 0), prefix


def regions(prefix):
    return [sbc.Region(start=p - 2 * B, end=p + L + 2 * B, sched=p, ncode=2,
                       lcode=L // 8, bcode=1, seq=s) for s, p in enumerate(prefix)]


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
