# =============================================================================
# test_acq_dc.py : DC share of the acquisition's search runs
# =============================================================================

import numpy as np
import pytest

from vzmodel import acq_dc, channel, tx
from vzmodel.tx import Config

FULL_SCALE = 1 << 15


def quantized(rows):
    i, q = tx.quantize(rows)
    return i + 1j * q


# -----------------------------------------------------------------------------
# Arithmetic
# -----------------------------------------------------------------------------


@pytest.mark.parametrize("n", tx.N_VALUES)
def test_integer_form_against_share(n):
    # Dm and Rm are truncated to about 9 and 17 bits, so groups within 3 %
    # of the level may fall either way. Below 2^17 the level Rm >> (3 + p)
    # is coarse, and R of a group with signal lies far above it.
    rng = np.random.default_rng(n)
    for _ in range(3000):
        r = int(rng.integers(1 << 17, 1 << int(rng.integers(18, 46))))
        share = rng.uniform(0, 4)
        magnitude = np.sqrt(share * n / 2 * r)
        d_cur = np.rint(magnitude * np.exp(2j * np.pi * rng.uniform()))
        d_half = np.rint(magnitude * rng.uniform() * np.exp(2j * np.pi * rng.uniform()))
        exact = acq_dc.dc_share(d_cur, d_half, r, n)
        flag = acq_dc.carries_dc(d_cur, d_half, r, n)
        if abs(exact - acq_dc.SHARE_LEVEL) > 0.03 * acq_dc.SHARE_LEVEL:
            assert flag == (exact >= acq_dc.SHARE_LEVEL), (r, d_cur, d_half, exact)


def test_silent_group_carries_no_dc():
    assert not acq_dc.carries_dc(0j, 0j, 0, 256)


def test_share_at_most_antennas():
    rng = np.random.default_rng(5)
    n = 256
    for antennas in (1, 2, 4):
        rows = quantized(rng.normal(0, 2000, (antennas, 4 * n))
                         + 5000 + 1j * rng.normal(0, 2000, (antennas, 4 * n)))
        _, e_cur, e_half, d_cur, d_half = acq_dc.window_sums(rows, n)
        r = np.maximum(e_cur, e_half)
        shares = [acq_dc.dc_share(d_cur[i], d_half[i], r[i], n) for i in range(r.size)]
        assert max(shares) <= antennas * (1 + 1e-9)
        assert max(shares) > 0.5 * antennas


# -----------------------------------------------------------------------------
# Preambles and DC changes through the search gear
# -----------------------------------------------------------------------------


@pytest.mark.parametrize("n,cfo", [(256, 0.0), (256, 0.9), (512, -0.9), (1024, 0.45)])
def test_preamble_run_carries_no_dc(n, cfo):
    cfg = Config(n=n, l=n // 4, b=16, d=12, bits=2, k=2)
    samples, _ = tx.Transmitter(n).frames([cfg] * 2)
    padded = channel.pad(samples, 3 * n, n)
    rows = channel.Link([channel.flat()] * 2, snr_db=30.0, cfo=cfo / n, seed=n).apply(padded)
    x = acq_dc.search_gear(quantized(rows), cfg.n_code)
    runs = acq_dc.search_runs(x, n)
    preambles = [run for run in runs if not run[2]]
    assert len(preambles) >= 2, runs
    assert all(not dc for _, _, dc in runs), runs


@pytest.mark.parametrize("n", (256, 512))
def test_dc_pulses_carry_dc(n):
    # Noise of 300 LSB rms per antenna and 13 pulses of 5 % of full scale on
    # one antenna, N/2 - 3N/16 to N/2 + 3N/16 groups long and 3N apart.
    rng = np.random.default_rng(n + 1)
    groups = 42 * n
    rows = 300 / np.sqrt(2) * (rng.normal(size=(2, groups)) + 1j * rng.normal(size=(2, groups)))
    widths = np.rint(np.linspace(n // 2 - 3 * n // 16, n // 2 + 3 * n // 16, 13)).astype(int)
    for pulse, width in enumerate(widths):
        rise = 3 * n + 3 * n * pulse
        rows[1, rise: rise + width] += 0.05 * FULL_SCALE * np.exp(0.6j)
    x = acq_dc.search_gear(quantized(rows), Config(n=n).n_code)
    runs = acq_dc.search_runs(x, n)
    assert len(runs) >= 6, f"only {len(runs)} runs from 13 pulses, the case does not arise"
    assert all(dc for _, _, dc in runs), runs
