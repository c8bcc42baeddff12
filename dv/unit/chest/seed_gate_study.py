#!/usr/bin/env python3
# =============================================================================
# seed_gate_study.py : calibration of the rate-seed and common-phase gates
# =============================================================================

import argparse
import itertools
import math
import multiprocessing
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from vzmodel import channel  # noqa: E402
from vzmodel import chest as ch  # noqa: E402

M32 = (1 << 32) - 1
L2 = ch.log2_q10

# criteria, fixed before the study
E_FLOOR = 0.016     # rad per symbol beyond the turn that zero rates leave
P_BAD = 0.01        # largest share of a cell's seeds taken and bad
E_PHASE = 0.004     # common-phase rate error, rad per symbol
X_STEP = 0.05
X_CEIL = 0.4

# s when the odd subcarriers of the preamble are exactly zero
S_SAT = 32767
Q_DISABLED = (1 << 17) - 1

# held-out realizations: generator seeds no test uses
CAL_SET = 7341
CHECK_SET = 7342
PHASE_SET = 7331
PHASE_CAL_SET = 7343
PHASE_CHECK_SET = 7344

# common-phase steps of the phase-gate sets, rad per symbol: half of the seeds
# up to STEP_SMALL, the other half from STEP_SMALL to STEP_LARGE
STEP_SMALL = 0.02
STEP_LARGE = 0.2

SIZES = (256, 1024, 4096)
SPACINGS = (6, 24)
ANTENNAS = (1, 4)
SNRS = (-10, -3, 0, 2, 3, 5, 10, 15, 20, 30, None)
DISTANCES = (1, 2, 4)
# LIMIT is the top tenth of the supported range, 0.45 to 0.5 sample per
# symbol or 360 to 400 ppm, whichever is lower
LIMIT = (-1, -1)
BANDS = ((0, 0), (0, 50), (50, 200), (200, 400), LIMIT)
CHANNELS = ("flat", "two-path", "exponential", "tilt")
DESIGN_GRID = (SNRS, BANDS, CHANNELS)
TRIALS = 100
TRIALS_SHORT = 30

# grid and constants of the release gate, for the studies of designs that
# were measured against it
RELEASE_SNRS = (-10, -3, 0, 5, 10, 15, 20, 30, None)
RELEASE_BANDS = ((0, 0), (0, 50), (50, 200), (200, 400))
RELEASE_CHANNELS = ("flat", "two-path", "exponential")
RELEASE_CONSTANTS = (510, 49872, 20013)

# lag buffer of the build whose seed lags are studied (--small takes 11), and
# the release lag of the trackers in place of the seed lag when LAG_RULE is off
LOG2_NMAX = 12
LAG_RULE = True
LAG_FORCE = None
# the pair-power term of the slope gate, off for the release gate
PAIR_TERM = True
PHASE_TRIALS = 150


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
REFERENCE = {}


def reference(n):
    if n not in REFERENCE:
        REFERENCE[n] = ch.Chest.reference(n)
    return REFERENCE[n]


def response(path, n):
    """Frequency response in natural subcarrier order, as Multipath.response."""
    impulse = np.zeros(n, complex)
    np.add.at(impulse, path.delays, path.taps)
    return np.fft.fftshift(np.fft.fft(impulse))


def short_paths(rng, span=8):
    """One to four Rayleigh paths of equal mean power within span samples."""
    count = int(rng.integers(1, 5))
    delays = np.concatenate([[0], np.sort(rng.choice(np.arange(1, span), count - 1,
                                                     replace=False))])
    taps = rng.normal(size=count) + 1j * rng.normal(size=count)
    return channel.Multipath(delays.astype(np.int64), taps / np.sqrt(np.sum(np.abs(taps) ** 2)))


def channel_response(rng, kind, num_ant, n, prefix):
    if kind == "flat":
        return np.stack([np.full(n, np.exp(2j * np.pi * rng.uniform())) for _ in range(num_ant)])
    if kind == "short":
        return np.stack([response(short_paths(rng), n) for _ in range(num_ant)])
    if kind == "short16":
        return np.stack([response(short_paths(rng, 16), n) for _ in range(num_ant)])
    if kind == "tilt":
        # two paths of equal power 1 to 1.5 samples apart, one fade in the band
        k = np.arange(-n // 2, n // 2)
        delay = rng.uniform(1.0, 1.5, num_ant)
        turn = rng.uniform(0, 2 * np.pi, (num_ant, 2))
        return (np.exp(1j * turn[:, :1])
                + np.exp(1j * turn[:, 1:] - 2j * np.pi * delay[:, None] * k[None, :] / n)) / math.sqrt(2)
    if kind == "exp16":
        return np.stack([response(channel.exponential_pdp(rng, 16, 3.0), n)
                         for _ in range(num_ant)])
    if kind == "two-path":
        paths = channel.two_path(rng, num_ant)
    else:
        paths = [channel.exponential_pdp(rng, prefix, prefix / 4.0,
                                         paths=min(channel.PATHS, prefix))
                 for _ in range(num_ant)]
    return np.stack([response(p, n) for p in paths])


def block_float(y):
    """16-bit mantissas with the peak in [2^14, 2^15) and the block exponent."""
    peak = max(np.abs(y.real).max(), np.abs(y.imag).max())
    bexp = int(np.floor(np.log2(peak))) - 14
    m = np.round(y / 2.0 ** bexp)
    return (np.clip(m.real, -32768, 32767).astype(np.int64),
            np.clip(m.imag, -32768, 32767).astype(np.int64), bexp)


def block_float_rows(y):
    """block_float of every trial of a (trials, antennas, N) array."""
    peak = np.maximum(np.abs(y.real), np.abs(y.imag)).max(axis=(1, 2))
    bexp = np.floor(np.log2(peak)).astype(np.int64) - 14
    m = np.round(y / (2.0 ** bexp)[:, None, None])
    return (np.clip(m.real, -32768, 32767).astype(np.int64),
            np.clip(m.imag, -32768, 32767).astype(np.int64), bexp)


def prefixes(n, band):
    """Prefixes whose supported offset range reaches into the band."""
    return [p for p in (n // 32, n // 8, n // 4)
            if band[1] == 0 or band == LIMIT or min(400e-6, 0.5 / (n + p)) > band[0] * 1e-6]


def draw(rng, n, dsp, num_ant, snr, dist, band, kind, trials, wide, prefix_fixed=None,
         spread=0.0):
    """Record pilots and preamble of a batch of seeds, with their true drift.

    The drift within a symbol turns subcarrier k by up to pi*k*eps either side
    of its centre. In a data symbol this leaves interference of (pi*k*eps)^2/3
    of the subcarrier's power, taken as Gaussian. A preamble has signal on the
    even subcarriers only, which keep (pi*k*eps)^2/12 of it, while the odd
    ones receive (pi*k*eps)^2/4 of the neighbouring power.

    Only the pilots of the data symbol are drawn. Its block exponent follows
    from the largest component a corner point can reach plus four standard
    deviations of the noise, in place of the peak of the whole symbol.

    With spread, half of the seeds have one antenna whose noise lies up to
    spread dB above that of the others. A fixed prefix replaces the drawn one.
    """
    gsp = dsp // 3
    ku = 13 * n // 32
    k = np.arange(-n // 2, n // 2)
    used = (np.abs(k) >= 1) & (np.abs(k) <= ku)
    even = used & (k % 2 == 0)
    ref = reference(n).astype(float)
    allowed = prefixes(n, band) if prefix_fixed is None else [prefix_fixed]
    prefix = np.array([allowed[i] for i in rng.integers(0, len(allowed), trials)])
    if band[1] == 0:
        eps = np.zeros(trials)
    elif band == LIMIT:
        high = np.minimum(400e-6, 0.5 / (n + prefix))
        eps = rng.uniform(0.9 * high, high) * rng.choice((-1, 1), trials)
    else:
        high = np.minimum(band[1] * 1e-6, np.minimum(400e-6, 0.5 / (n + prefix)))
        eps = rng.uniform(band[0] * 1e-6, high) * rng.choice((-1, 1), trials)
    drift = eps * (n + prefix)
    if wide:
        small = rng.random(trials) < 0.5
        size = np.where(small, rng.uniform(0, STEP_SMALL, trials),
                        rng.uniform(STEP_SMALL, STEP_LARGE, trials))
        phase_step = size * rng.choice((-1, 1), trials)
    else:
        phase_step = rng.uniform(-STEP_SMALL, STEP_SMALL, trials)
    stagger = rng.integers(0, 3, trials)
    delay = rng.uniform(0, 8, trials)
    phase = rng.uniform(0, 2 * np.pi, trials)
    h = np.stack([channel_response(rng, kind, num_ant, n, int(p)) for p in prefix])
    power = np.abs(h) ** 2
    noise = 0.0 if snr is None else 10.0 ** (-snr / 10.0)
    if spread and snr is not None and num_ant > 1:
        boost = np.ones((trials, num_ant))
        pick = np.nonzero(rng.random(trials) < 0.5)[0]
        worse = rng.integers(0, num_ant, pick.size)
        boost[pick, worse] = 10.0 ** (rng.uniform(0, spread, pick.size) / 10)
        noise = noise * boost[:, :, None]
    turn = (np.pi * k[None, :] * eps[:, None]) ** 2 * used[None, :]

    # pilots of the tracking-only data symbol
    corner = 31 * math.sqrt(3.0 / (2 * (32 * 32 - 1))) * math.sqrt(2.0)
    rec_i = np.zeros((trials, num_ant, n), np.int32)
    rec_q = np.zeros((trials, num_ant, n), np.int32)
    peak = (np.abs(h) * corner).max(axis=(1, 2))
    peak = peak + 4 * np.sqrt((noise + power * (turn / 3.0)[:, None, :]).max(axis=(1, 2)) / 2)
    b_rec = np.floor(np.log2(peak)).astype(np.int64) - 14
    for s in range(3):
        rows = np.nonzero(stagger == s)[0]
        cols = seed_grid(n, dsp, s)[0] + n // 2
        hk = h[np.ix_(rows, np.arange(num_ant), cols)]
        kk = k[cols]
        rot = np.exp(-2j * np.pi * kk[None, :] * delay[rows, None] / n + 1j * phase[rows, None])
        floor = noise[rows] if np.ndim(noise) else noise
        var = floor + np.abs(hk) ** 2 * (turn[np.ix_(rows, cols)] / 3.0)[:, None, :]
        y = hk * (ref[cols][None, :] * rot)[:, None, :]
        y = y + np.sqrt(var / 2) * (rng.normal(size=y.shape) + 1j * rng.normal(size=y.shape))
        m = np.round(y / (2.0 ** b_rec[rows])[:, None, None])
        rec_i[np.ix_(rows, np.arange(num_ant), cols)] = np.clip(m.real, -32768, 32767)
        rec_q[np.ix_(rows, np.arange(num_ant), cols)] = np.clip(m.imag, -32768, 32767)

    # preamble d symbols later, in single precision
    rot = np.exp(-2j * np.pi * k[None, :] * (delay + dist * drift)[:, None] / n
                 + 1j * (phase + dist * phase_step)[:, None]).astype(np.complex64)
    share = np.where(even, 1.0 / 12.0, 0.25)
    var = noise + power.astype(np.float32) * (turn * share[None, :]).astype(np.float32)[:, None, :]
    y = h.astype(np.complex64) * ((ref * even).astype(np.float32)[None, :] * rot)[:, None, :]
    y = y + np.sqrt(var / 2) * (rng.standard_normal(y.shape, np.float32)
                                + 1j * rng.standard_normal(y.shape, np.float32))
    pre = block_float_rows(y)
    return (rec_i, rec_q, b_rec), pre, stagger, drift, phase_step


# -----------------------------------------------------------------------------
# Seed arithmetic of the specification
# -----------------------------------------------------------------------------
def design_setup():
    """Seeds at the seed lag with the pair term, on the calibration grid."""
    global LAG_RULE, PAIR_TERM, SNRS, BANDS, CHANNELS
    LAG_RULE, PAIR_TERM = True, True
    SNRS, BANDS, CHANNELS = DESIGN_GRID


def release_setup():
    """Seeds at the trackers' lag without the pair term, on the release grid."""
    global LAG_RULE, PAIR_TERM, SNRS, BANDS, CHANNELS
    LAG_RULE, PAIR_TERM = False, False
    SNRS, BANDS, CHANNELS = RELEASE_SNRS, RELEASE_BANDS, RELEASE_CHANNELS


def lag_extra(n, dsp, dist):
    """f' of the seed lag, as the model takes it."""
    if LAG_FORCE is not None:
        return LAG_FORCE
    if not LAG_RULE:
        return 0
    log2g = (dsp // 3).bit_length() - 1
    return ch.seed_lag_extra(n.bit_length() - 1, log2g, dist.bit_length() - 1, LOG2_NMAX)


def seed_grid(n, dsp, stagger, extra=0):
    """Grid points of the record and the index pairs that enter Sd at the seed lag."""
    log2n = n.bit_length() - 1
    gsp = dsp // 3
    log2g = gsp.bit_length() - 1
    ku = 13 * n // 32
    grid = np.arange(-ku, ku + 1, gsp)
    gk = grid[(np.mod(grid >> log2g, 3) == stagger) & (grid != 0)]
    lag = dsp << (max(0, log2n - log2g - 5) + extra)
    prev = np.searchsorted(gk, gk - lag)
    ok = (prev < gk.size) & (gk[np.minimum(prev, gk.size - 1)] == gk - lag)
    return gk, np.nonzero(ok)[0], prev[ok]


def cell_seeds(rng, n, dsp, num_ant, snr, dist, band, kind, trials, wide=False, **options):
    """Gate terms and errors of a batch of seeds of one cell."""
    log2n = n.bit_length() - 1
    ku = 13 * n // 32
    k = np.arange(-n // 2, n // 2)
    used = (np.abs(k) >= 1) & (np.abs(k) <= ku)
    even = used & (k % 2 == 0)
    odd = used & (k % 2 != 0)
    ref = reference(n)
    shift = dist.bit_length() - 1
    bound = 1 << min(22, 32 - log2n)
    (ri, rq, b_rec), (pi_, pq, b_pre), stagger, drift, phase_step = draw(
        rng, n, dsp, num_ant, snr, dist, band, kind, trials, wide, **options)
    extra = lag_extra(n, dsp, dist)
    grids = [seed_grid(n, dsp, s, extra) for s in range(3)]

    # preamble S/N over the enabled antennas
    lsi = ch._sat(ref[None, None, :] * pi_, 16)
    lsq = ch._sat(ref[None, None, :] * pq, 16)
    pw = lsi * lsi + lsq * lsq
    sum_a = pw[:, :, even].sum(axis=(1, 2))
    sum_e = pw[:, :, odd].sum(axis=(1, 2))

    limit = ch.PHASE_SEED_LIMIT[log2n - 8]
    out = {key: np.zeros(trials, np.int64)
           for key in ("s", "sig", "prec", "pairs", "pair", "sig_p", "prec_p")}
    for key in ("valid", "live", "in_bound", "in_range"):
        out[key] = np.zeros(trials, bool)
    for key in ("err", "dev", "edge", "err_p", "edge_p"):
        out[key] = np.zeros(trials)
    for t in range(trials):
        gk, up, lo = grids[stagger[t]]
        idx = gk + n // 2
        wi = ch._sat(ref[idx] * ri[t][:, idx].astype(np.int64), 16)
        wq = ch._sat(ref[idx] * rq[t][:, idx].astype(np.int64), 16)
        db = max(-15, min(0, int(b_rec[t] - b_pre[t])))
        sh = 16 - db
        ai = ch._sat((wi * (1 << 16) + (1 << (sh - 1))) >> sh, 16)
        aq = ch._sat((wq * (1 << 16) + (1 << (sh - 1))) >> sh, 16)
        zi = (lsi[t][:, idx] * ai + lsq[t][:, idx] * aq).sum(axis=0)
        zq = (lsq[t][:, idx] * ai - lsi[t][:, idx] * aq).sum(axis=0)
        ti = ch._sat((zi + (1 << 15)) >> 16, 18)
        tq = ch._sat((zq + (1 << 15)) >> 16, 18)
        sd_re = int((ti[up] * ti[lo] + tq[up] * tq[lo]).sum())
        sd_im = int((tq[up] * ti[lo] - ti[up] * tq[lo]).sum())
        power = int((ti[up] ** 2 + tq[up] ** 2 + ti[lo] ** 2 + tq[lo] ** 2).sum())
        mag, alpha, norm = ch.angle_of(sd_re, sd_im)
        e_r = ch._wrap(((alpha * 21846) >> (log2n + 3)) & M32, 32) >> extra
        rho = e_r >> shift

        a_sum, e_sum = int(sum_a[t]), int(sum_e[t])
        s = S_SAT if e_sum == 0 else L2(a_sum - e_sum) - L2(e_sum)
        pair = ch.pair_term(mag, norm, power) if PAIR_TERM else 0
        base = L2(up.size) + L2(num_ant) + s + pair
        out["s"][t] = s
        out["pairs"][t] = up.size
        out["pair"][t] = pair
        out["valid"][t] = a_sum > e_sum
        out["live"][t] = mag > 0
        out["in_bound"][t] = -bound < rho < bound
        out["sig"][t] = 2 * L2(abs(alpha)) + base
        out["prec"][t] = base + 2048 * (shift + extra)
        rho_true = -drift[t] * 2.0 ** 32 / n
        out["err"][t] = abs(rho - rho_true) * 2 * np.pi * ku / 2.0 ** 32
        out["edge"][t] = abs(rho_true) * 2 * np.pi * ku / 2.0 ** 32
        out["dev"][t] = (rho - rho_true) * np.sign(rho_true) * 2 * np.pi * ku / 2.0 ** 32

        # common-phase seed with the measured slope removed
        z0_re, z0_im = int(zi.sum()), int(zq.sum())
        z1_re, z1_im = int((gk * ti).sum()), int((gk * tq).sum())
        c = (e_r * ch.TWO_PI_Q13) >> 16
        _, beta, _ = ch.angle_of((z0_re << ch.Z0_SCALE) + c * z1_im,
                                 (z0_im << ch.Z0_SCALE) - c * z1_re)
        rho_p = ch._wrap(((beta << 8) >> shift) & M32, 32)
        base_p = L2(gk.size) + L2(num_ant) + s
        out["sig_p"][t] = 2 * L2(abs(beta)) + base_p
        out["prec_p"][t] = base_p + 2048 * shift
        out["in_range"][t] = -limit <= e_r <= limit
        out["err_p"][t] = abs(np.angle(np.exp(1j * (rho_p * 2 * np.pi / 2.0 ** 32
                                                    - phase_step[t]))))
        out["edge_p"][t] = abs(phase_step[t])
    out["bad"] = out["err"] > out["edge"] + E_FLOOR
    out["bad_p"] = out["err_p"] > out["edge_p"] + E_FLOOR
    return out


# -----------------------------------------------------------------------------
# Sets
# -----------------------------------------------------------------------------
def cells_of():
    cells = []
    for cell in itertools.product(SIZES, SPACINGS, ANTENNAS, SNRS, DISTANCES, BANDS, CHANNELS):
        if prefixes(cell[0], cell[5]):
            cells.append(cell)
    return cells


def run_cell(job):
    base, cell_id, cell, trials, wide = job
    rng = np.random.default_rng([base, cell_id])
    return cell, cell_seeds(rng, *cell, trials, wide)


def run_set(base, trials, jobs, wide=False):
    work = [(base, i, cell, trials, wide) for i, cell in enumerate(cells_of())]
    if jobs > 1:
        with multiprocessing.Pool(jobs) as pool:
            results = pool.map(run_cell, work, chunksize=4)
    else:
        results = [run_cell(w) for w in work]
    return dict(results)


def flatten(cells):
    keys = list(cells)
    flat = {name: np.concatenate([cells[c][name] for c in keys]) for name in cells[keys[0]]}
    flat["cell"] = np.concatenate([np.full(cells[c]["s"].size, i) for i, c in enumerate(keys)])
    sizes = np.array([cells[c]["s"].size for c in keys])
    return keys, flat, sizes


# -----------------------------------------------------------------------------
# Calibration
# -----------------------------------------------------------------------------
def taken(flat, s_floor, q_sig, q_abs):
    return (flat["valid"] & flat["live"] & flat["in_bound"] & (flat["s"] >= s_floor)
            & ((flat["sig"] >= q_sig) | (flat["prec"] >= q_abs)))


def phase_view(flat):
    """The common-phase terms under the names that calibrate() reads."""
    view = dict(flat)
    view.update(sig=flat["sig_p"], prec=flat["prec_p"], bad=flat["bad_p"],
                in_bound=flat["in_bound"] & flat["in_range"],
                live=np.ones_like(flat["live"]))
    return view


def taken_p(flat, s_floor, q_sig_p, q_abs_p):
    return (flat["valid"] & flat["in_bound"] & flat["in_range"] & (flat["s"] >= s_floor)
            & ((flat["sig_p"] >= q_sig_p) | (flat["prec_p"] >= q_abs_p)))


def feasible(bad, limit, s_floor, q_sig, q_abs):
    pick = taken(bad, s_floor, q_sig, q_abs)
    counts = np.bincount(bad["cell"][pick], minlength=limit.size)
    return bool(np.all(counts <= limit))


def least_q(bad, limit, s_floor, q_sig, q_abs, which, low, high):
    """Smallest feasible value of one constant, the other one held."""
    def ok(q):
        return feasible(bad, limit, s_floor, q if which == 0 else q_sig, q if which == 1 else q_abs)
    if not ok(high):
        return None
    while high - low > 1:
        mid = (low + high) // 2
        if ok(mid):
            high = mid
        else:
            low = mid
    return high


def calibrate(flat, sizes, floors=None):
    limit = np.floor(P_BAD * sizes + 1e-9).astype(np.int64)
    bad = {name: values[flat["bad"]] for name, values in flat.items()}
    good = {name: values[~flat["bad"]] for name, values in flat.items()}
    low = int(min(flat["sig"].min(), flat["prec"].min())) - 1
    best = None
    if floors is None:
        floors = [round(db * 1024 * math.log2(10) / 10) for db in np.arange(0.0, 30.5, 0.5)]
    for s_floor in floors:
        q_sig_least = least_q(bad, limit, s_floor, 0, Q_DISABLED, 0, low, Q_DISABLED)
        q_abs_least = least_q(bad, limit, s_floor, Q_DISABLED, 0, 1, low, Q_DISABLED)
        if q_sig_least is None or q_abs_least is None:
            continue
        # walk Q_SIG up from its least value, each with its least Q_ABS
        for q_sig in range(q_sig_least, q_sig_least + 24 * 1024, 64):
            q_abs = least_q(bad, limit, s_floor, q_sig, 0, 1, low, Q_DISABLED)
            if q_abs is None:
                continue
            count = int(taken(good, s_floor, q_sig, q_abs).sum())
            if best is None or count > best[0]:
                best = (count, s_floor, q_sig, q_abs)
            if q_abs <= q_abs_least:
                break
    return best


# -----------------------------------------------------------------------------
# Common-phase limit x_max (pure delay, no drift within the symbol)
# -----------------------------------------------------------------------------
def phase_seed(rng, n, dsp, num_ant, dist):
    log2n = n.bit_length() - 1
    gsp = dsp // 3
    log2g = gsp.bit_length() - 1
    ku = 13 * n // 32
    prefix = int(rng.choice((n // 32, n // 8, n // 4)))
    eps_max = min(400e-6, 0.5 / (n + prefix))
    eps = rng.uniform(-eps_max, eps_max)
    drift = eps * (n + prefix)
    phase_step = rng.uniform(-0.02, 0.02)
    stagger = int(rng.integers(0, 3))
    kind = CHANNELS[int(rng.integers(0, len(CHANNELS)))]
    h = channel_response(rng, kind, num_ant, n, prefix)
    k = np.arange(-n // 2, n // 2)
    used = (np.abs(k) >= 1) & (np.abs(k) <= ku)
    pilots = used & (np.mod(k - stagger * gsp, dsp) == 0)
    delay = rng.uniform(0, 8)
    phase = rng.uniform(0, 2 * np.pi)
    ref = reference(n)

    levels = np.arange(-31, 32, 2) * math.sqrt(3.0 / (2 * (32 * 32 - 1)))
    x = np.zeros(n, complex)
    x[used] = rng.choice(levels, used.sum()) + 1j * rng.choice(levels, used.sum())
    x[pilots] = ref[pilots]
    ri, rq, b_rec = block_float((h * (x * np.exp(-2j * np.pi * k * delay / n + 1j * phase))[None, :]).T)
    x = np.where(used & (k % 2 == 0), ref, 0).astype(complex)
    rot = np.exp(-2j * np.pi * k * (delay + dist * drift) / n + 1j * (phase + dist * phase_step))
    pi_, pq, b_pre = block_float((h * (x * rot)[None, :]).T)

    extra = lag_extra(n, dsp, dist)
    gk, up, lo = seed_grid(n, dsp, stagger, extra)
    idx = gk + n // 2
    refc = ref[:, None]
    wi, wq = ch._sat(refc[idx] * ri[idx], 16), ch._sat(refc[idx] * rq[idx], 16)
    li, lq = ch._sat(refc[idx] * pi_[idx], 16), ch._sat(refc[idx] * pq[idx], 16)
    db = max(-15, min(0, b_rec - b_pre))
    sh = 16 - db
    ai = ch._sat((wi * (1 << 16) + (1 << (sh - 1))) >> sh, 16)
    aq = ch._sat((wq * (1 << 16) + (1 << (sh - 1))) >> sh, 16)
    zi = (li * ai + lq * aq).sum(axis=1)
    zq = (lq * ai - li * aq).sum(axis=1)
    ti = ch._sat((zi + (1 << 15)) >> 16, 18)
    tq = ch._sat((zq + (1 << 15)) >> 16, 18)
    sd = (int((ti[up] * ti[lo] + tq[up] * tq[lo]).sum()),
          int((tq[up] * ti[lo] - ti[up] * tq[lo]).sum()))
    _, ang_d, _ = ch.angle_of(*sd)
    e_r = ch._wrap(((ang_d * 21846) >> (log2n + 3)) & M32, 32) >> extra
    shift = dist.bit_length() - 1

    z0 = (int(zi.sum()), int(zq.sum()))
    z1 = (int((gk * ti).sum()), int((gk * tq).sum()))
    c = (e_r * ch.TWO_PI_Q13) >> 16
    _, beta, _ = ch.angle_of((z0[0] << 13) + c * z1[1], (z0[1] << 13) - c * z1[0])
    rho_p = ch._wrap(((beta << 8) >> shift) & M32, 32)
    phase_err = abs(np.angle(np.exp(1j * (rho_p * 2 * np.pi / 2.0 ** 32 - phase_step))))
    x_turn = 2 * np.pi * abs(e_r) * ku / 2.0 ** 32
    return x_turn, phase_err, e_r, c


def phase_limit(n, x_max):
    return math.floor(x_max * 2.0 ** 32 / (2 * math.pi * (13 * n // 32)))


def calibrate_phase(trials):
    seeds = []
    for cell_id, cell in enumerate(itertools.product(SIZES, SPACINGS, ANTENNAS, DISTANCES)):
        rng = np.random.default_rng([PHASE_SET, cell_id])
        seeds += [phase_seed(rng, *cell) for _ in range(trials)]
    x_max = 0.0
    for step in range(1, int(round(X_CEIL / X_STEP)) + 1):
        x = step * X_STEP
        if max([err for turn, err, _, _ in seeds if turn <= x] or [0.0]) > E_PHASE:
            break
        x_max = x
    worst = max([err for turn, err, _, _ in seeds if turn <= x_max] or [0.0])
    worst_c = max([abs(c) for _, _, e_r, c in seeds if abs(e_r) <= phase_limit(256, x_max)] or [0])
    return x_max, worst, worst_c, len(seeds)


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def band_name(band):
    return "limit" if band == LIMIT else f"{band[0]}-{band[1]} ppm"


def snr_name(snr):
    return "noiseless" if snr is None else f"{snr} dB"


def cell_counts(keys, flat, sizes, pick, bad):
    """Per cell: seeds taken and bad, good seeds, good seeds taken, cells beyond P_BAD."""
    bad_taken = np.bincount(flat["cell"][pick & bad], minlength=len(keys))
    good_all = np.bincount(flat["cell"][~bad], minlength=len(keys))
    good_taken = np.bincount(flat["cell"][pick & ~bad], minlength=len(keys))
    over = [(keys[i], bad_taken[i], sizes[i]) for i in range(len(keys))
            if bad_taken[i] > P_BAD * sizes[i] + 1e-9]
    return bad_taken, good_all, good_taken, over


def print_over(over, bad_taken, sizes):
    print(f"cells beyond P_BAD: {len(over)}")
    for cell, count, size in over:
        print(f"  {cell_name(cell)}: {count} of {size}")
    print(f"largest share of a cell taken and bad: {max(bad_taken / sizes):.3f}")


def print_snr_bands(title, keys, good_all, good_taken):
    print(title)
    print("SNR       " + "".join(f"{band_name(b):>13s}" for b in BANDS) + "          all")
    for snr in SNRS:
        row = []
        for band in BANDS + (None,):
            ids = [i for i, c in enumerate(keys) if c[3] == snr and (band is None or c[5] == band)]
            total = good_all[ids].sum()
            row.append(f"{good_taken[ids].sum() / total:13.3f}" if total else "            -")
        print(f"{snr_name(snr):10s}" + "".join(row))


def report(cells, s_floor, q_sig, q_abs):
    keys, flat, sizes = flatten(cells)
    pick = taken(flat, s_floor, q_sig, q_abs)
    bad_taken, good_all, good_taken, over = cell_counts(keys, flat, sizes, pick, flat["bad"])
    print(f"\ncheck set: {len(keys)} cells, {sizes.sum()} seeds, "
          f"{pick.sum()} taken, {(pick & flat['bad']).sum()} taken and bad")
    print_over(over, bad_taken, sizes)

    print_snr_bands("\nshare of good seeds taken, by SNR and offset band (all other cells pooled)",
                    keys, good_all, good_taken)

    print("\nshare of good seeds taken, by N, D and antennas (noiseless and 30 dB, d 1)")
    for n, dsp, ant in itertools.product(SIZES, SPACINGS, ANTENNAS):
        row = []
        for band in BANDS:
            ids = [i for i, c in enumerate(keys) if c[:3] == (n, dsp, ant)
                   and c[3] in (None, 30) and c[4] == 1 and c[5] == band]
            total = good_all[ids].sum()
            row.append(f"{good_taken[ids].sum() / total:9.3f}" if total else "        -")
        print(f"N {n:4d} D {dsp:2d} {ant} ant " + "".join(row))

    print("\ncells at 10 dB and above with drift that lose their seeds (under 10 % of the good"
          " ones taken), counted over d, band and channel kind")
    groups = {}
    for i, cell in enumerate(keys):
        if cell[3] in (10, 15, 20, 30, None) and cell[5] != (0, 0) and good_all[i] > 0:
            group = groups.setdefault(cell[:4], [0, 0])
            group[1] += 1
            group[0] += int(good_taken[i] < 0.1 * good_all[i])
    print(f"  {sum(g[0] for g in groups.values())} of {sum(g[1] for g in groups.values())} cells")
    for group, (lost, total) in groups.items():
        if lost:
            n, dsp, ant, snr = group
            print(f"  N {n:4d} D {dsp:2d} {ant} ant {snr_name(snr):9s} {lost:3d} of {total}")


def report_phase(cells, s_floor_p, q_sig_p, q_abs_p, slope):
    """Common-phase seeds under its floor and thresholds, slope = (S_FLOOR, Q_SIG, Q_ABS)."""
    keys, flat, sizes = flatten(cells)
    pick = taken_p(flat, s_floor_p, q_sig_p, q_abs_p)
    bad = flat["bad_p"]
    bad_taken, good_all, good_taken, over = cell_counts(keys, flat, sizes, pick, bad)
    sig = flat["sig_p"] >= q_sig_p
    prec = flat["prec_p"] >= q_abs_p
    print(f"\ncommon-phase seeds, S_FLOOR_P = {s_floor_p}, Q_SIG_P = {q_sig_p}, "
          f"Q_ABS_P = {q_abs_p}: {pick.sum()} of {sizes.sum()} taken, "
          f"{(pick & bad).sum()} taken and bad, {(~bad).sum()} good")
    print(f"taken on significance alone {(pick & sig & ~prec).sum()}, on precision alone "
          f"{(pick & prec & ~sig).sum()}, on both {(pick & sig & prec).sum()}, "
          f"without the slope seed {(pick & ~taken(flat, *slope)).sum()}")
    print_over(over, bad_taken, sizes)
    worst = flat["err_p"][pick].max() if pick.any() else 0.0
    print(f"largest error of a taken seed: {worst:.4f} rad per symbol")

    print_snr_bands("\nshare of good common-phase seeds taken, by SNR and offset band",
                    keys, good_all, good_taken)


def cell_name(cell):
    n, dsp, ant, snr, dist, band, kind = cell
    return f"N {n} D {dsp} {ant} ant {snr_name(snr)} d {dist} {band_name(band)} {kind}"


def phase_gate(slope, trials, jobs, calibrated=True):
    """Common-phase floor and thresholds on the sets with large steps, slope = (S_FLOOR,
    Q_SIG, Q_ABS)."""
    found = None
    if calibrated:
        cal = run_set(PHASE_CAL_SET, trials, jobs, wide=True)
        keys, flat, sizes = flatten(cal)
        found = calibrate(phase_view(flat), sizes)
        if found is None:
            print("\nno common-phase constants meet the criterion on the calibration set")
        else:
            count_p, s_floor_p, q_sig_p, q_abs_p = found
            good_p = int((~flat["bad_p"]).sum())
            k_sig = math.sqrt(2.0 ** (q_sig_p / 1024) * (2 * math.pi / 2 ** 24) ** 2)
            sigma_abs = math.sqrt(2.0 ** (-q_abs_p / 1024))
            print(f"\ncommon-phase calibration set, steps up to {STEP_LARGE} rad per symbol")
            print(f"S_FLOOR_P = {s_floor_p} ({s_floor_p * 10 / 1024 / math.log2(10):.1f} dB), "
                  f"Q_SIG_P = {q_sig_p}, Q_ABS_P = {q_abs_p}")
            print(f"calibration set: {count_p} of {good_p} good seeds taken")
            print(f"significance at the threshold: |beta| >= {k_sig:.2f} sigma_P; predicted "
                  f"error at the precision threshold: {sigma_abs:.4f} rad per symbol")
            report_phase(cal, s_floor_p, q_sig_p, q_abs_p, slope)
        del cal

    check = run_set(PHASE_CHECK_SET, trials, jobs, wide=True)
    if found is not None:
        print("\ncommon-phase check set, calibrated constants")
        report_phase(check, *found[1:], slope)
    print("\ncommon-phase check set, constants of the model")
    report_phase(check, ch.S_FLOOR_P, ch.Q_SIG_P, ch.Q_ABS_P, slope)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--short", action="store_true", help=f"{TRIALS_SHORT} seeds per cell")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--phase", action="store_true",
                        help="common-phase gate only, on the model's slope constants")
    parser.add_argument("--check", action="store_true",
                        help="no calibration, the model's constants on the check sets only")
    parser.add_argument("--small", action="store_true",
                        help="seed lags of the small build's lag buffer")
    args = parser.parse_args()
    global LOG2_NMAX
    if args.small:
        LOG2_NMAX = 11
    trials = TRIALS_SHORT if args.short else TRIALS

    if args.check or args.phase:
        print(f"model constants S_FLOOR {ch.S_FLOOR}, Q_SIG {ch.Q_SIG}, Q_ABS {ch.Q_ABS}, "
              f"{trials} seeds per cell")
        if args.check:
            report(run_set(CHECK_SET, trials, args.jobs), ch.S_FLOOR, ch.Q_SIG, ch.Q_ABS)
        phase_gate((ch.S_FLOOR, ch.Q_SIG, ch.Q_ABS), trials, args.jobs, calibrated=args.phase)
        if args.phase:
            report_x_max(args.short)
        return

    cal = run_set(CAL_SET, trials, args.jobs)
    keys, flat, sizes = flatten(cal)
    count, s_floor, q_sig, q_abs = calibrate(flat, sizes)
    good = int((~flat["bad"]).sum())
    print(f"criterion: bad beyond |true| + {E_FLOOR} rad per symbol, at most {P_BAD} "
          f"of a cell's seeds taken and bad, {trials} seeds per cell, {len(keys)} cells")
    print(f"S_FLOOR = {s_floor} ({s_floor * 10 / 1024 / math.log2(10):.1f} dB)")
    print(f"Q_SIG   = {q_sig}")
    print(f"Q_ABS   = {q_abs}")
    print(f"calibration set: {count} of {good} good seeds taken")
    # sigma^2 = 2/(n a rho) for pairs of equal power, scaled by the pair term
    k_sig = math.sqrt(2.0 ** (q_sig / 1024) * (2 * math.pi / 2 ** 24) ** 2 / 2)
    sigma_abs = math.sqrt(2 / 2.0 ** (q_abs / 1024))
    print(f"significance at the threshold: |alpha| >= {k_sig:.2f} sigma; predicted band-edge "
          f"error at the precision threshold: {13 / 3 * sigma_abs:.4f} rad per symbol")

    report(run_set(CHECK_SET, trials, args.jobs), s_floor, q_sig, q_abs)
    phase_gate((s_floor, q_sig, q_abs), trials, args.jobs)

    report_x_max(args.short)


def report_x_max(short):
    x_max, worst, worst_c, count = calibrate_phase(PHASE_TRIALS // 5 if short else PHASE_TRIALS)
    print(f"\nx_max = {x_max:.2f} rad from {count} pure-delay seeds, largest common-phase "
          f"rate error within it {worst:.4f} rad, largest |c| within E(256) {worst_c}")
    for n in (256, 512, 1024, 2048, 4096):
        print(f"E({n}) = {phase_limit(n, x_max)}")


if __name__ == "__main__":
    main()
