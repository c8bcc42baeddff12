# =============================================================================
# acq_dc.py : DC share of the acquisition's search runs
# =============================================================================
"""Running half-window sums of the acquisition and the DC share test of each
group, after the acquisition specification (Running Sums, Threshold Test and
DC Share), with the search gear of the input stage in floating point."""

import numpy as np

SHARE_LEVEL = 1 / 8
RM_W = 17
DM_W = 12
TA_RESET = 0x4000


# -----------------------------------------------------------------------------
# Running sums
# -----------------------------------------------------------------------------


def window_sums(samples, n):
    """P, E_cur, E_half and D_cur, D_half of every group, over all antennas.

    samples holds one row of integer complex samples per antenna. Group i
    pairs cur = x[i] with half = x[i - N/2] and sums the last N/2 groups.
    Groups before the first full window are left out, so entry j belongs to
    group j + N - 1.
    """
    half_n = n // 2
    x = np.asarray(samples, dtype=complex)
    cur = x[:, half_n:]
    half = x[:, :-half_n]

    def running(terms):
        total = np.cumsum(terms.sum(axis=0))
        return total[half_n - 1:] - np.concatenate([[0], total[:-half_n]])

    p = running(cur * np.conj(half))
    e_cur = running(np.abs(cur) ** 2)
    e_half = running(np.abs(half) ** 2)
    d_cur = running(cur)
    d_half = running(half)
    return p, np.rint(e_cur).astype(np.int64), np.rint(e_half).astype(np.int64), d_cur, d_half


# -----------------------------------------------------------------------------
# Threshold test and DC share
# -----------------------------------------------------------------------------


def bitlen(value):
    return int(value).bit_length()


def norm_shift(r):
    """Shift s and mantissa Rm of step 1 of the threshold test."""
    s = max(0, bitlen(r) - RM_W)
    return s, int(r) >> s


def above_threshold(p, r, ta_code=TA_RESET):
    """Step 2 and 3 of the threshold test for one group."""
    if r == 0:
        return False
    s, rm = norm_shift(r)
    pm_re = int(round(p.real)) >> s
    pm_im = int(round(p.imag)) >> s
    x = -((-ta_code * rm) >> 16)
    return pm_re * pm_re + pm_im * pm_im >= x * x


def dc_share(d_cur, d_half, r, n):
    """max(|D_cur|², |D_half|²) / ((N/2)·R) in floating point."""
    if r == 0:
        return 0.0
    return max(abs(d_cur) ** 2, abs(d_half) ** 2) / (n / 2 * r)


def carries_dc(d_cur, d_half, r, n):
    """The divider-free test of the share against 1/8 for one group."""
    if r == 0:
        return False
    s, rm = norm_shift(r)
    u = n.bit_length() - 2
    t = -(-(s + u) // 2)
    p = 2 * t - s - u
    level = rm >> (3 + p)
    for d in (d_cur, d_half):
        dm_re = int(round(d.real)) >> t
        dm_im = int(round(d.imag)) >> t
        limit = 1 << (DM_W - 1)
        assert -limit <= dm_re < limit and -limit <= dm_im < limit, "Dm beyond 12 bits"
        if dm_re * dm_re + dm_im * dm_im >= level:
            return True
    return False


# -----------------------------------------------------------------------------
# Search runs
# -----------------------------------------------------------------------------


def search_runs(samples, n, ta_code=TA_RESET, plateau=16):
    """Runs of plateau to 2N groups above the threshold and whether each carries DC.

    Returns (first entry, last entry, carries DC) per run, entries as in
    window_sums. A run with a group that carries DC is not a preamble.
    """
    p, e_cur, e_half, d_cur, d_half = window_sums(samples, n)
    r = np.maximum(e_cur, e_half)
    above = [above_threshold(p[i], r[i], ta_code) for i in range(p.size)]
    runs = []
    start = None
    for i, flag in enumerate(above + [False]):
        if flag and start is None:
            start = i
        elif not flag and start is not None:
            if plateau <= i - start <= 2 * n:
                dc = any(carries_dc(d_cur[j], d_half[j], r[j], n) for j in range(start, i))
                runs.append((start, i - 1, dc))
            start = None
    return runs


def search_gear(samples, n_code, shift=6):
    """Input samples after the DC removal at a fixed gear, in floating point.

    The estimate A follows y = x - A with a step of y·2^-s per sample, s the
    gear plus the N code, as the input stage specification gives it without
    its rounding.
    """
    gain = 2.0 ** -(shift + n_code)
    x = np.asarray(samples, dtype=complex)
    out = np.empty_like(x)
    estimate = np.zeros(x.shape[0], dtype=complex)
    for i in range(x.shape[1]):
        y = x[:, i] - estimate
        out[:, i] = y
        estimate = estimate + y * gain
    return np.rint(out.real) + 1j * np.rint(out.imag)
