# =============================================================================
# acq_model.py : acquisition model and frame generator from the specification
# =============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cordic"))
import cordic_model  # noqa: E402

MASK32 = (1 << 32) - 1
NORM_W = 17          # mantissa width of R after normalization
CFO_NORM_W = 16      # magnitude bits of the CFO source at the CORDIC input
DC_SHARE_SHIFT = 3   # former DC share level 2^-3, kept for the studies
DC_MAN_W = 12        # mantissa width of X in the DC run test
DC_RUN_C_SQ = (9, 256)  # c^2 of the DC run test, c = 3/16


# -----------------------------------------------------------------------------
# Frame generation
# -----------------------------------------------------------------------------
def lfsr_values(n):
    s = 0x7FF
    out = np.zeros(n, dtype=int)
    for m in range(n):
        f = ((s >> 10) ^ (s >> 8)) & 1
        out[m] = f
        s = ((s << 1) | f) & 0x7FF
    return 1 - 2 * out


def preamble_body(n):
    ku = 13 * n // 32
    p = lfsr_values(n)
    spec = np.zeros(n, dtype=complex)
    for k in range(-n // 2, n // 2):
        if k != 0 and abs(k) <= ku and k % 2 == 0:
            spec[k % n] = p[k + n // 2]
    return np.fft.ifft(spec) * n / np.sqrt(2 * ku // 2 * 1.0)


def data_body(n, rng):
    ku = 13 * n // 32
    spec = np.zeros(n, dtype=complex)
    idx = [k % n for k in range(-ku, ku + 1) if k != 0]
    spec[idx] = (rng.choice([-1, 1], len(idx)) + 1j * rng.choice([-1, 1], len(idx))) / np.sqrt(2)
    return np.fft.ifft(spec) * n / np.sqrt(len(idx))


def make_stream(n, l, k_data, frames, lead, rng, snr_db, cfo, ants, rms=3000.0,
                preamble=True, tail=0, head=0, paths=None):
    """Complex baseband groups per antenna (int16 I/Q) and the true t0 list.
    head data symbols go ahead of the first frame. paths, when given, holds
    one impulse response per antenna in place of a random phase."""
    parts = [np.zeros(lead, dtype=complex)]
    t0s = []
    pos = lead
    for _ in range(head):
        body = data_body(n, rng)
        parts.append(np.concatenate([body[-l:], body]))
        pos += n + l
    for _ in range(frames):
        syms = [preamble_body(n) if preamble else data_body(n, rng)]
        syms += [data_body(n, rng) for _ in range(k_data)]
        for j, body in enumerate(syms):
            if j == 0:
                t0s.append(pos)
            parts.append(np.concatenate([body[-l:], body]))
            pos += n + l
    parts.append(np.zeros(tail, dtype=complex))
    plain = np.concatenate(parts)
    total = len(plain)
    rotation = np.exp(2j * np.pi * cfo * np.arange(total) / n)
    clean = plain * rotation
    signal_on = np.zeros(total, dtype=bool)
    signal_on[lead:pos] = True
    noise_std = rms / np.sqrt(10 ** (snr_db / 10.0))
    out_i = np.zeros((total, ants), dtype=np.int64)
    out_q = np.zeros((total, ants), dtype=np.int64)
    for a in range(ants):
        if paths is None:
            gain = rms * np.exp(2j * np.pi * rng.random())
            faded = clean * gain
        else:
            faded = np.convolve(plain, paths[a])[:total] * rotation * rms
        x = faded + (rng.normal(0, noise_std / np.sqrt(2), total)
                     + 1j * rng.normal(0, noise_std / np.sqrt(2), total))
        out_i[:, a] = np.clip(np.round(x.real), -32768, 32767)
        out_q[:, a] = np.clip(np.round(x.imag), -32768, 32767)
    return out_i, out_q, t0s


# -----------------------------------------------------------------------------
# Metric
# -----------------------------------------------------------------------------
def bitlen(x):
    x = np.asarray(x, dtype=np.int64)
    out = np.zeros(x.shape, dtype=np.int64)
    y = x.copy()
    for _ in range(64):
        nz = y > 0
        if not nz.any():
            break
        out += nz
        y = y >> 1
    return out


def metric(pr, pi, r, thresh):
    s = np.maximum(0, bitlen(r) - NORM_W)
    rm = r >> s
    prm = pr >> s
    pim = pi >> s
    # rounded up, so that a group of small R needs a nonzero P
    x = -((-thresh * rm) >> 16)
    above = (prm * prm + pim * pim >= x * x) & (r != 0)
    return above, prm, pim


# -----------------------------------------------------------------------------
# Tap-level model used against the RTL
# -----------------------------------------------------------------------------
def tap_sums(cur_i, cur_q, half_i, half_q, full_i, full_q, restarts, n_after):
    """Running sums from the taps themselves. restarts: group indices where
    the sums restart; n_after[j]: N in force from restart j on. Returns Pr,
    Pi, R and a metric-valid flag per group."""
    total = cur_i.shape[0]
    new_re = (cur_i * half_i + cur_q * half_q).sum(axis=1)
    new_im = (cur_q * half_i - cur_i * half_q).sum(axis=1)
    old_re = (half_i * full_i + half_q * full_q).sum(axis=1)
    old_im = (half_q * full_i - half_i * full_q).sum(axis=1)
    e_cur = (cur_i * cur_i + cur_q * cur_q).sum(axis=1)
    e_half = (half_i * half_i + half_q * half_q).sum(axis=1)
    e_full = (full_i * full_i + full_q * full_q).sum(axis=1)
    pr = np.zeros(total, dtype=np.int64)
    pi = np.zeros(total, dtype=np.int64)
    ec = np.zeros(total, dtype=np.int64)
    eh = np.zeros(total, dtype=np.int64)
    valid = np.zeros(total, dtype=bool)
    cuts = list(restarts) + [total]
    for j, (start, stop) in enumerate(zip(cuts[:-1], cuts[1:])):
        half = n_after[j] // 2
        idx = np.arange(stop - start)
        sub = idx >= half
        seg = slice(start, stop)
        pr[seg] = np.cumsum(new_re[seg] - np.where(sub, old_re[seg], 0))
        pi[seg] = np.cumsum(new_im[seg] - np.where(sub, old_im[seg], 0))
        ec[seg] = np.cumsum(e_cur[seg] - np.where(sub, e_half[seg], 0))
        eh[seg] = np.cumsum(e_half[seg] - np.where(sub, e_full[seg], 0))
        valid[seg] = idx >= half - 1
    return pr, pi, np.maximum(ec, eh), valid


def tap_dc_sums(cur_i, cur_q, half_i, half_q, full_i, full_q, restarts, n_after):
    """Sample sums of the current and the older half window, per component,
    over the same windows as tap_sums."""
    total = cur_i.shape[0]
    sums = []
    for new, old in ((cur_i, half_i), (cur_q, half_q), (half_i, full_i), (half_q, full_q)):
        entering, leaving = new.sum(axis=1), old.sum(axis=1)
        out = np.zeros(total, dtype=np.int64)
        cuts = list(restarts) + [total]
        for j, (start, stop) in enumerate(zip(cuts[:-1], cuts[1:])):
            sub = np.arange(stop - start) >= n_after[j] // 2
            seg = slice(start, stop)
            out[seg] = np.cumsum(entering[seg] - np.where(sub, leaving[seg], 0))
        sums.append(out)
    return sums


def dc_flag(r, dc_sums, n_at):
    """Groups whose half-window sample sum reaches 1/8 of (N/2) R: with s the
    shift of R, u = log2 N - 1 and t = ceil((s + u) / 2), a half window
    carries DC when (D_re >> t)^2 + (D_im >> t)^2 >= Rm >> (3 + 2t - s - u)."""
    s = np.maximum(0, bitlen(r) - NORM_W)
    rm = r >> s
    u = np.array([int(n).bit_length() - 2 for n in n_at], dtype=np.int64)
    t = (s + u + 1) >> 1
    bar = rm >> (DC_SHARE_SHIFT + 2 * t - s - u)
    cur_re, cur_im, half_re, half_im = dc_sums
    cur = (cur_re >> t) ** 2 + (cur_im >> t) ** 2
    half = (half_re >> t) ** 2 + (half_im >> t) ** 2
    return (cur >= bar) | (half >= bar)


def dc_run_terms(pr, pi, r, dc_sums, n_at):
    """Per group X = xm 2^ex, about max(|D_cur|^2, |D_half|^2)/(N/2), and
    Y = ym 2^ey, about |P|^2, of the DC run test. xm holds the top 12 bits of
    dq = max(|Dm_cur|^2, |Dm_half|^2) and ym the 16-bit reference mantissa
    of Pm_re^2 + Pm_im^2. A zero dq gives xm = 0 and ex = 0, and a zero
    Pm gives ym = 0 and ey = 2s."""
    s = np.maximum(0, bitlen(r) - NORM_W)
    u = np.array([int(n).bit_length() - 2 for n in n_at], dtype=np.int64)
    t = (s + u + 1) >> 1
    cur_re, cur_im, half_re, half_im = dc_sums
    dq = np.maximum((cur_re >> t) ** 2 + (cur_im >> t) ** 2,
                    (half_re >> t) ** 2 + (half_im >> t) ** 2)
    v = bitlen(dq) - DC_MAN_W
    xm = np.where(v >= 0, dq >> np.maximum(v, 0), dq << np.maximum(-v, 0))
    ex = np.where(dq > 0, 2 * t - u + v, 0)
    lhs = (pr >> s) ** 2 + (pi >> s) ** 2
    w = bitlen(lhs) - 16
    ym = np.where(w >= 0, lhs >> np.maximum(w, 0), lhs << np.maximum(-w, 0))
    ey = np.where(lhs > 0, w, 0) + 2 * s
    return xm, ex, ym, ey


def dc_run_values(terms):
    """X and Y of every group as doubles, with the terms themselves. Mantissas
    of 12 and 16 bits with exponents of -15 to 78 are exact in double
    precision, so the maxima are found exactly."""
    xm, ex, ym, ey = terms
    x = np.ldexp(xm.astype(float), ex.astype(int))
    y = np.ldexp(ym.astype(float), ey.astype(int))
    return x, y, terms


def dc_run_decide(xm, ex, ym, ey):
    """Decision on the held maxima by d = 2 ex + 8 - ey: DC from -2 up,
    xm^2 >= 9 ym 2^-d from -5 to -3, none from -6 down or with a zero
    maximum."""
    xm, ex, ym, ey = int(xm), int(ex), int(ym), int(ey)
    if xm == 0 or ym == 0:
        return False
    d = 2 * ex + 8 - ey
    if d >= -2:
        return True
    if d >= -5:
        return xm * xm >= (9 * ym) << -d
    return False


def dc_run_exact(xm, ex, ym, ey):
    """256 X^2 >= 9 Y on whole numbers, with a zero maximum giving no DC."""
    xm, ex, ym, ey = int(xm), int(ex), int(ym), int(ey)
    if xm == 0 or ym == 0:
        return False
    left, right = 256 * xm * xm, 9 * ym
    shift = 2 * ex - ey
    return (left << shift >= right) if shift >= 0 else (left >= right << -shift)


def dc_run_flag(dc, first, stop):
    """The DC run test of the run of groups first to stop - 1 on the values
    of dc_run_values."""
    x, y, (xm, ex, ym, ey) = dc
    if stop <= first:
        return False
    kx = first + int(np.argmax(x[first:stop]))
    ky = first + int(np.argmax(y[first:stop]))
    return dc_run_decide(xm[kx], ex[kx], ym[ky], ey[ky])


def run_logic(times, above, valid, prm, pim, rm, hold, n_at, l_search, search, checks,
              kill=(), skip=(), dc=None, takes=None):
    """Group-by-group run logic. n_at[k]: N in force at group k. checks: list
    of (first group index at which the check is armed, lo, hi). Returns found
    events and check results, each with the group index that produced it, and
    the groups of the window that gives its plateau reference (the run of a
    found event, the above-threshold groups of a check window). A found event
    carries the coarse CFO of its run: the reference group's P when that
    group's coefficient is at least 3/4, the run sum S of P otherwise. A run
    that carries DC is not reported. dc is either a per-group flag, any of
    whose groups marks the run, or the values of the DC run test
    (dc_run_values).

    After each group in kill (a reset, a search start or a cycle of DC hold in
    search) a run can start only at a group that follows one with a valid
    metric below the threshold, valid meaning N/2 groups added since the
    restart. Results still in flight from the old sums do not count, so the
    first such metric comes after the invalid groups of the restart.
    Above-threshold groups before it form no run, give no check hit and no
    reference. takes, when given, receives per group (taken into a run,
    first of its run)."""
    hold = max(1, hold)
    armed = False
    restarted = True
    found = []
    results = []
    run = 0
    sr = si = 0
    start = end = 0
    first = 0
    pending = None
    check_iter = iter(sorted(checks, key=lambda c: c[0]))
    next_check = next(check_iter, None)
    for k in range(len(times)):
        if k in kill:
            run = 0
            pending = None
            armed = False
            restarted = False
        if k in skip:
            continue
        n = int(n_at[k])
        run_max = 2 * n
        while next_check is not None and next_check[0] <= k:
            pending = dict(lo=next_check[1], hi=next_check[2], ok=False, hits=[])
            next_check = next(check_iter, None)
        hit = bool(valid[k] and above[k]) and armed
        if not valid[k]:
            restarted = True
        elif restarted and not above[k]:
            armed = True
        run_next = run if run > run_max else run + 1
        if pending is not None and not search[k]:
            t = times[k]
            lo_d = (t - pending["lo"]) & MASK32
            hi_d = (pending["hi"] - t) & MASK32
            if lo_d < 2 ** 31 and hi_d < 2 ** 31 and hit:
                pending["hits"].append(k)
                if run_next >= hold:
                    pending["ok"] = True
            if hi_d >= 2 ** 31:
                results.append(dict(index=k, ok=pending["ok"], window=pending["hits"]))
                pending = None
        elif search[k]:
            pending = None
        if takes is not None:
            takes[k] = (hit, hit and run == 0)
        if hit:
            if run == 0:
                start = times[k]
                first = k
                sr, si = int(prm[k]), int(pim[k])
            elif run <= run_max:
                sr += int(prm[k])
                si += int(pim[k])
            run = run_next
            end = times[k]
            continue
        if isinstance(dc, tuple):
            carries_dc = dc_run_flag(dc, first, k)
        else:
            carries_dc = dc is not None and bool(np.any(dc[first:k]))
        if hold <= run <= run_max and search[k] and not carries_dc:
            span = (end - start) & MASK32
            mid = (start + (span >> 1)) & MASK32
            pre = (mid - (n - 1) - l_search // 2) & MASK32
            window = list(range(first, k))
            ref = reference_group(prm, pim, rm, window)
            high = level_high(reduced_pair(prm, pim, rm, ref))
            ang, inc = coarse_cfo(prm[ref], pim[ref], n) if high else coarse_cfo(sr, si, n)
            found.append(dict(index=k, pre=pre, inc=inc, angle=ang, run=run, mid=mid,
                              window=window, ref_group=ref, from_group=high))
        run = 0
    return found, results


def level_high(pair):
    """Coefficient a/b of a reduced pair at or above 3/4."""
    (na, xa), (nb, xb) = pair
    d = xa - xb
    if na == 0 or d <= -2:
        return False
    if d >= 1:
        return True
    return (na << (2 + d)) >= 3 * nb


def coarse_cfo(pm_re, pm_im, n):
    """CORDIC angle of P mantissas or of their run sum, and the NCO increment."""
    pm_re, pm_im = int(pm_re), int(pm_im)
    shift = max(0, (abs(pm_re) | abs(pm_im)).bit_length() - CFO_NORM_W)
    _, _, ang = cordic_model.cordic([pm_re >> shift], [pm_im >> shift], [0], [False], 18, 16, 16)
    ang = int(ang[0])
    log2n = int(n).bit_length() - 1
    return ang, (ang << (17 - log2n)) & MASK32


# -----------------------------------------------------------------------------
# Plateau reference
# -----------------------------------------------------------------------------
def leading_one(u):
    """16-bit mantissa with a leading one and signed exponent; (0, 0) for 0."""
    u = int(u)
    if u == 0:
        return 0, 0
    k = u.bit_length()
    m = u >> (k - 16) if k >= 16 else u << (16 - k)
    return m, k - 16


def ratio_greater(a, b):
    """a[0]/a[1] > b[0]/b[1] for pairs of (mantissa, exponent) values."""
    (na, xna), (da, xda) = a
    (nb, xnb), (db, xdb) = b
    left, right = na * db, nb * da
    shift = (xna + xdb) - (xnb + xda)
    if shift >= 0:
        return left << shift > right
    return left > right << -shift


def reduced_pair(prm, pim, rm, k):
    a = int(prm[k]) ** 2 + int(pim[k]) ** 2
    return leading_one(a), leading_one(int(rm[k]) ** 2)


def reference_group(prm, pim, rm, groups):
    """Group of the largest a/b among the given groups with a nonzero Rm,
    a = Prm^2 + Pim^2 and b = Rm^2 reduced to (mantissa, exponent), the
    earliest group winning a tie. None when no group qualifies."""
    best, best_pair = None, None
    for k in groups:
        if rm[k] == 0:
            continue
        pair = reduced_pair(prm, pim, rm, k)
        if best is None or ratio_greater(pair, best_pair):
            best, best_pair = int(k), pair
    return best


def plateau_reference(prm, pim, rm, window):
    """Reference pair (a, b) of a window given as a group mask, or None."""
    k = reference_group(prm, pim, rm, np.nonzero(window)[0])
    return None if k is None else reduced_pair(prm, pim, rm, k)


def stream_sums(r_i, r_q, n):
    """Half-symbol sums P and R of a stream of groups, with the metric-valid
    flag, as the unit forms them from its taps with lag N from the start."""
    total = r_i.shape[0]
    half = n // 2

    def shifted(x, lag):
        out = np.zeros_like(x)
        out[lag:] = x[:total - lag]
        return out

    return tap_sums(r_i, r_q, shifted(r_i, half), shifted(r_q, half), shifted(r_i, n),
                    shifted(r_q, n), [0], [n])


def search_reference(r_i, r_q, n, thresh):
    """Reference of the longest run of above-threshold groups in a stream,
    the run that search reports for a single preamble."""
    pr, pi, r, valid = stream_sums(r_i, r_q, n)
    above, prm, pim = metric(pr, pi, r, thresh)
    above &= valid
    s = np.maximum(0, bitlen(r) - NORM_W)
    rm = r >> s
    best_run, run_start = (0, 0), None
    for k in range(len(above) + 1):
        on = k < len(above) and above[k]
        if on and run_start is None:
            run_start = k
        if not on and run_start is not None:
            if k - run_start > best_run[1] - best_run[0]:
                best_run = (run_start, k)
            run_start = None
    window = np.zeros(len(above), dtype=bool)
    window[best_run[0]:best_run[1]] = True
    return plateau_reference(prm, pim, rm, window)
