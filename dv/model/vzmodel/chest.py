# =============================================================================
# chest.py : bit-exact channel estimator model
# =============================================================================

import numpy as np

# -----------------------------------------------------------------------------
# Constants of the arithmetic
# -----------------------------------------------------------------------------
KIND_GUARD, KIND_DATA, KIND_PILOT, KIND_PRE = 0, 1, 2, 3

TRACK_KP = 2          # posterior gain 2^-2
TRACK_KI = 4          # rate gain 2^-4
NOISE_KS = 2          # noise smoothing 2^-2
G_TARGET = 11         # mean combined gain near 2^11
ZT_SHIFT = 16         # pilot correlation rounded to 18 bits
CORDIC_NORM = 21      # CORDIC input below 2^21
TWO_PI_Q13 = 51472    # round(2 pi 2^13)
Z0_SCALE = 13         # Z0 against the slope term
LOG2_K = 737          # log2(1.6467603) in Q.10
DB_PER_L2 = 771       # 10 log10(2) in Q8.8 per Q.10 unit, scaled by 1024
SNR_NONE = -32768
FLAG_ABORT = 2
FLAG_TRAIN = 6

M32 = (1 << 32) - 1
SEQ_MASK = 0xFFFF

# -----------------------------------------------------------------------------
# Rate seed gate
# -----------------------------------------------------------------------------
FLAG_LOCK_FIRST = 5
RATE_BOUND_LOG2 = 22  # plausibility bound 2^min(22, 32 - log2 N)
S_SAT = 32767         # preamble S/N when the odd subcarriers carry nothing
GATE_W = 18           # common-phase significance and precision, two's complement
SEED_GATE_W = 20      # slope significance and precision, two's complement

# Seed calibration: SNR floor and gate constants of both seeds in Q.10 log2
# units, the largest band-edge turn of a common-phase seed and its slope
# limit E(N) by N code
S_FLOOR = 0
Q_SIG = 49049
Q_ABS = 20502
S_FLOOR_P = 850
Q_SIG_P = 49613
Q_ABS_P = 14959
X_MAX = 0.4
PHASE_SEED_LIMIT = {0: 2629097, 1: 1314548, 2: 657274, 3: 328637, 4: 164318}

# -----------------------------------------------------------------------------
# Antenna weights, usable symbols and rate conversion
# -----------------------------------------------------------------------------
U_MAX = 15            # weight shift 2^-u, u clamped to 0..15
USE_W = 34            # T of the usable-symbol gate, two's complement
S_ZERO = -(1 << 30)   # s of a zero common-phase sum
RT_BITS = 25          # RT(i) = round(2^25 / (512 + i))
Q_USE = 9024          # usable-symbol threshold, Tracker Gate Calibration
T_MIN = 1024          # log2(1 + S/N) per pilot of a preamble below which an antenna has no signal


def weight_shifts(lam, lam_floor, enabled, sig=None):
    """u(a) from the noise state at a symbol start; zero when no antenna is
    enabled. sig flags the antennas whose last preamble showed S/N per pilot
    of 0 dB or more; while an enabled one does, the others take U_MAX and
    set no reference."""
    level = [max(v, lam_floor) for v in lam]
    sig = sig if sig is not None else [True] * len(lam)
    any_sig = any(s_ and on for s_, on in zip(sig, enabled))
    live = [v for v, on, s_ in zip(level, enabled, sig) if on and (s_ or not any_sig)]
    if not live:
        return np.zeros(len(lam), dtype=np.int64)
    low = min(live)
    return np.array([U_MAX if any_sig and not s_ else min(U_MAX, max(0, (v - low) >> 10))
                     for v, s_ in zip(level, sig)], dtype=np.int64)


def rate_table(i):
    """RT(i) = round(2^25 / (512 + i)) for i = 0 to 128."""
    width = 512 + i
    return ((1 << (RT_BITS + 1)) + width) // (2 * width)


def convert_rates(r_rate, p_rate, l_old, log2n_old, l_new, log2n_new):
    """Rates converted to a new symbol length, both modulo 2^32."""
    i0 = l_old << (12 - log2n_old)
    i1 = l_new << (12 - log2n_new)
    factor = rate_table(i0) * (512 + i1)
    r = (_wrap(r_rate, 32) * factor + (1 << (RT_BITS - 1))) >> RT_BITS
    t = RT_BITS - log2n_new + log2n_old
    p = (_wrap(p_rate, 32) * factor + (1 << (t - 1))) >> t
    return r & M32, p & M32


def usable_term(mag, shift, v_old, e_sum, e_max, pilots, antennas):
    """T = 2 s + L2(n) + min(L2(sum E) - L2(E max), L2(a)) of the usable-symbol gate, 34 bits."""
    if mag == 0:
        snr = S_ZERO
    else:
        snr = (log2_q10(mag) + 1024 * shift - LOG2_K + log2_q10(65536 + v_old) - 16384
               - log2_q10(e_sum))
    share = min(log2_q10(e_sum) - log2_q10(e_max), log2_q10(antennas))
    return _wrap(2 * snr + log2_q10(pilots) + share, USE_W)


def rate_bound(log2n):
    """B(N) of the plausibility bound."""
    return 1 << min(RATE_BOUND_LOG2, 32 - log2n)


def seed_lag_extra(log2n, log2g, shift, log2_nmax):
    """Lag exponent of a seed over that of the trackers, f' of Slope Rate Seed.

    The seed lag is 4 lambda/d, 3N/(8d), held to half the lag buffer of the
    build.
    """
    q = max(0, log2n - log2g - 5)
    return max(0, min(q + 2 - shift, log2_nmax - 6) - q)


def phase_seed_limit(x_max, n):
    """E(N) = floor(x_max 2^32 / (2 pi Ku)) for a band-edge turn x_max."""
    return int(np.floor(x_max * 2.0 ** 32 / (2 * np.pi * (13 * n // 32))))


def _wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def _sat(value, bits):
    hi = (1 << (bits - 1)) - 1
    return np.clip(value, -hi - 1, hi)


# -----------------------------------------------------------------------------
# Tables
# -----------------------------------------------------------------------------


def sine_table():
    """Quarter-wave sine, 257 entries, 2^16 = 1.0."""
    i = np.arange(257)
    return np.round(65536.0 * np.sin(2 * np.pi * i / 1024)).astype(np.int64)


def log_table():
    """log2(1 + (i + 0.5)/64) in Q.10, 64 entries."""
    i = np.arange(64)
    return np.round(1024.0 * np.log2(1.0 + (i + 0.5) / 64)).astype(np.int64)


def exp_table():
    """2^(j/64) with 2^15 = 1.0, 64 entries."""
    j = np.arange(64)
    return np.round(32768.0 * 2.0 ** (j / 64.0)).astype(np.int64)


# Grid points of the four taps in steps of G from the left grid point gL:
# inside the band, at its low and high edge, and for gL = -2G, -G, 0 and G,
# where subcarrier 0 has no value
STENCILS = ((-1, 0, 1, 2),
            (0, 1, 2, 3),
            (-2, -1, 0, 1),
            (-1, 0, 1, 3),
            (-1, 0, 2, 3),
            (-2, -1, 1, 2),
            (-2, 0, 1, 2))
WEIGHT_ONE = 1 << 16


def stencil_kind(left, last):
    """Stencil of the items whose left grid point is left*G, band edge last*G."""
    left = np.asarray(left, dtype=np.int64)
    kind = np.where(left == -last, 1, np.where(left >= last - 1, 2, 0))
    near = (left >= -2) & (left <= 1)
    return np.where(near, left + 5, kind)


def weight_table():
    """Lagrange weights (256, 4), index kind·32 + (log2 G - 1)·8 + f, 2^16 = 1.0.

    Each row is rounded and its largest weight takes the rounding residue,
    so that every row sums to exactly 2^16.
    """
    table = np.zeros((256, 4), dtype=np.int64)
    for kind, nodes in enumerate(STENCILS):
        for lg in (1, 2, 3):
            g = 1 << lg
            for f in range(g):
                x = f / g
                w = []
                for i, xi in enumerate(nodes):
                    p = 1.0
                    for j, xj in enumerate(nodes):
                        if j != i:
                            p *= (x - xj) / (xi - xj)
                    w.append(p)
                row = np.round(np.array(w) * WEIGHT_ONE).astype(np.int64)
                row[np.argmax(np.abs(row))] += WEIGHT_ONE - row.sum()
                table[(kind << 5) | ((lg - 1) << 3) | f] = row
    return table


SIN_T = sine_table()
WEIGHT_T = weight_table()
LOG_T = log_table()
EXP_T = exp_table()

ATAN_Q31 = [536870912, 316933406, 167458907, 85004756, 42667331, 21354465,
            10679838, 5340245, 2670163, 1335087, 667544, 333772, 166886, 83443,
            41722, 20861, 10430, 5215, 2608, 1304, 652, 326, 163, 81]


def sincos(phase10):
    """(cos, sin) of a 10-bit phase, arrays allowed."""
    phase10 = np.asarray(phase10, dtype=np.int64)

    def sin_of(p):
        q = (p >> 8) & 3
        i = p & 255
        mag = np.where((q & 1) == 0, SIN_T[i], SIN_T[256 - i])
        return np.where(q >= 2, -mag, mag)

    return sin_of((phase10 + 256) & 1023), sin_of(phase10 & 1023)


def log2_q10(x):
    """Q.10 log2 of a non-negative integer, L2(0) = 0."""
    x = int(x)
    if x <= 0:
        return 0
    m = x.bit_length() - 1
    idx = ((x << 6) >> m) & 63
    return m * 1024 + int(LOG_T[idx])


def cordic_vector(x, y, in_w=24, angle_w=24, stages=22):
    """Vectoring result (magnitude, angle) of the shared CORDIC."""
    guard = 3
    xw = in_w + 2 + guard
    zw = angle_w + guard
    xs = x << guard
    ys = y << guard
    flip = x < 0
    if flip:
        xs, ys = -xs, -ys
    z = (1 << (zw - 1)) if flip else 0
    for i in range(stages):
        a = (ATAN_Q31[i] + (1 << (31 - zw))) >> (32 - zw) if i < 24 else 0
        if ys < 0:
            xs, ys, z = xs - (ys >> i), ys + (xs >> i), z - a
        else:
            xs, ys, z = xs + (ys >> i), ys - (xs >> i), z + a
        xs = _wrap(xs, xw)
        ys = _wrap(ys, xw)
        z &= (1 << zw) - 1
    mag = (xs + (1 << (guard - 1))) >> guard
    mag = int(_sat(mag, in_w))
    ang = ((z + (1 << (guard - 1))) & ((1 << zw) - 1)) >> guard
    return mag, _wrap(ang, angle_w)


def normalize(re, im):
    """Shift so both parts lie below 2^CORDIC_NORM; returns (x, y, shift)."""
    ca = re ^ (-1 if re < 0 else 0)
    cb = im ^ (-1 if im < 0 else 0)
    shift = max(0, (ca | cb).bit_length() - CORDIC_NORM)
    return re >> shift, im >> shift, shift


def angle_of(re, im):
    x, y, shift = normalize(re, im)
    if x == 0 and y == 0:
        return 0, 0, shift
    mag, ang = cordic_vector(x, y)
    return mag, ang, shift


def mod3(j):
    return j % 3


def preamble_snr(a_sum, e_sum):
    """S/N s of a seeding preamble in Q.10 log2 units, None when sum A <= sum E."""
    if a_sum <= e_sum:
        return None
    if e_sum == 0:
        return S_SAT
    return log2_q10(a_sum - e_sum) - log2_q10(e_sum)


def gate_terms(snr, count, antennas, angle, shift, extra=0, width=GATE_W):
    """Significance and precision of a seed angle, two's complement of width bits."""
    base = log2_q10(count) + log2_q10(antennas) + snr + extra
    significance = _wrap(2 * log2_q10(abs(angle)) + base, width)
    precision = _wrap(base + 2048 * shift, width)
    return significance, precision


def pair_term(mag, norm, power):
    """Pair-power term of the slope gate: 2 L2|Sd| - 2 L2(P) + 2048.

    mag and norm are the CORDIC magnitude and normalization shift of Sd, power
    the pair power P. The term is 0 for pairs of equal power and falls as the
    two points of the pairs differ in power.
    """
    return 2 * (log2_q10(mag) + 1024 * norm - LOG2_K) - 2 * log2_q10(power) + 2048


def seed_gate(snr, pairs, antennas, angle, shift, pair=0):
    """Floor, significance and precision decisions of a slope seed.

    snr is s from preamble_snr, pairs the count of pairs in Sd, angle the
    CORDIC angle of Sd in 24-bit units, shift log2 d plus the lag exponent f'
    and pair the pair-power term.
    """
    significance, precision = gate_terms(snr, pairs, antennas, angle, shift, pair, SEED_GATE_W)
    floor = snr >= S_FLOOR
    return dict(seed_floor=floor, seed_significance=significance,
                seed_precision=precision, seed_significant=significance >= Q_SIG,
                seed_precise=precision >= Q_ABS,
                seed_gate=floor and (significance >= Q_SIG or precision >= Q_ABS))


def phase_seed_gate(snr, points, antennas, beta, shift):
    """Common-phase gate on the angle beta of U and the count of grid points in Z0.

    The SNR floor is not part of it and is applied with the other conditions.
    """
    significance, precision = gate_terms(snr, points, antennas, beta, shift)
    return dict(seed_phase_significance=significance, seed_phase_precision=precision,
                seed_phase_significant=significance >= Q_SIG_P,
                seed_phase_precise=precision >= Q_ABS_P,
                seed_phase_gate=significance >= Q_SIG_P or precision >= Q_ABS_P)


# -----------------------------------------------------------------------------
# Estimator
# -----------------------------------------------------------------------------


class Chest:
    """Channel estimator state, advanced one symbol at a time."""

    def __init__(self, num_ant=4, log2_nmax=12):
        self.num_ant = num_ant
        self.depth = 1 << (log2_nmax - 1)
        self.log2_nmax = log2_nmax
        self.reset()

    def reset(self):
        na = self.num_ant
        self.ram = np.zeros((self.depth, na), dtype=np.int64)
        self.ram_q = np.zeros((self.depth, na), dtype=np.int64)
        self.have_pre = False
        self.n_pre = 0
        self.l_pre = 0
        self.d_pre = 0
        self.r_post = 0
        self.p_post = 0
        self.r_rate = 0
        self.p_rate = 0
        self.lab_r = [0, 0, 0]
        self.lab_p = [0, 0, 0]
        self.lab_b = [0, 0, 0]
        self.lab_v = [65536, 65536, 65536]
        self.bexp_ref = 0
        self.lam = [0] * na
        self.w_ok = False
        self.g_exp = 0
        self.train_valid = False
        self.train_stagger = 0
        self.train_n = 0
        self.train_l = 0
        self.train_d = 0
        self.train_bexp = 0
        self.train_shift = 0
        self.train_moves = 0
        self.train_target = 0
        self.train_expect = 0
        self.seq_last = None
        self.seq_break = False
        self.weigh = False
        self.en_last = None
        self.sig = [False] * na

    # -------------------------------------------------------------------------
    def symbol(self, desc, r, ant_en, tf_shift, floor):
        """Process one symbol.

        desc: dict with sym, n_code, d_code, move, bexp, flags, seq.
        r: int array (N, num_ant, 2) of mantissas in natural subcarrier order.
        Returns a dict with kind (N), h (N, num_ant, 2), w_man, w_exp, g_exp,
        snr (None when the symbol reports none) and the alignment values.
        """
        na = self.num_ant
        n = 256 << desc["n_code"]
        log2n = 8 + desc["n_code"]
        gsp = 2 << desc["d_code"]
        log2g = 1 + desc["d_code"]
        dsp = 3 * gsp
        ku = 13 * n // 32
        j = desc["sym"]
        pre = j == 0
        abort = bool((desc["flags"] >> FLAG_ABORT) & 1)
        train = bool((desc["flags"] >> FLAG_TRAIN) & 1) and not pre
        # The block exponent is a signed 6-bit field
        bexp = ((int(desc["bexp"]) + 32) % 64) - 32
        en = [bool((ant_en >> a) & 1) for a in range(na)]
        lam_floor = log2_q10(floor)

        # sequence break
        seq = desc["seq"] & SEQ_MASK
        if (self.seq_last is None or seq != (self.seq_last + 1) & SEQ_MASK
                or (desc["flags"] >> FLAG_LOCK_FIRST) & 1):
            self.seq_break = True
        self.seq_last = seq

        # symbol setup
        self.lam = [_wrap(v + 2048 * (self.bexp_ref - bexp), 20) for v in self.lam]
        self.bexp_ref = bexp
        # antenna weights only once every enabled antenna has been measured
        if en != self.en_last:
            self.weigh = False
        self.en_last = en
        u = (weight_shifts(self.lam, lam_floor, en, self.sig) if self.weigh
             else np.zeros(na, dtype=np.int64))
        move_sh = (desc["move"] << (32 - log2n)) & M32
        # a stored tracking-only symbol opens a new record instead
        seed = False
        if not train or abort:
            seed = self.follow_record(desc, pre, move_sh) and not abort
        if train:
            return self.train_symbol(desc, r, abort, n, log2g, ku, gsp, bexp)
        if pre:
            est_ok = not abort
        else:
            est_ok = (self.have_pre and desc["n_code"] == self.n_pre
                      and desc["d_code"] == self.d_pre)
        upd_ok = est_ok and not abort

        w_man = [0] * na
        w_exp = [63] * na
        g_exp = 0
        if est_ok and self.w_ok and not pre:
            g_exp = self.g_exp
            for a in range(na):
                if not en[a]:
                    continue
                lam = max(self.lam[a], lam_floor)
                x = g_exp * 1024 - lam
                ipart = x >> 10
                m = int(EXP_T[(x & 1023) >> 4])
                e = 15 - ipart
                if e < 0:
                    e, m = 0, 65535
                if e > 63:
                    e = 63
                w_man[a], w_exp[a] = m, e

        k = np.arange(-n // 2, n // 2)
        used = (np.abs(k) >= 1) & (np.abs(k) <= ku)
        ref = self.reference(n)
        s = 0 if pre else mod3(j - 1)
        if pre:
            kind = np.where(used & (k % 2 == 0), KIND_PRE, KIND_GUARD)
        else:
            pil = used & (np.mod(k - s * gsp, dsp) == 0)
            kind = np.where(pil, KIND_PILOT, np.where(used, KIND_DATA, KIND_GUARD))

        ri = r[:, :, 0].astype(np.int64)
        rq = r[:, :, 1].astype(np.int64)
        p = ref[:, None]
        ls_i = _sat(p * ri, 16)
        ls_q = _sat(p * rq, 16)

        grid = np.arange(-ku, ku + 1, gsp)
        gidx = (grid + n // 2)
        gphase = np.mod(grid >> log2g, 3)
        addr = (grid >> log2g) & (self.depth - 1)

        out = dict(kind=kind.astype(np.int64), w_man=w_man, w_exp=w_exp,
                   g_exp=g_exp, snr=None, seq=desc["seq"], u=[int(v) for v in u])
        h = np.zeros((n, na, 2), dtype=np.int64)

        if not est_ok:
            out["h"] = h
            out["snr"] = SNR_NONE
            if pre:
                self.have_pre = False
                self.w_ok = False
            return out

        if pre:
            vi = ls_i[gidx]
            vq = ls_q[gidx]
            if not self.have_pre or self.seq_break:
                self.r_rate = self.p_rate = 0
            elif desc["n_code"] != self.n_pre or desc["l_code"] != self.l_pre:
                self.r_rate, self.p_rate = convert_rates(self.r_rate, self.p_rate, self.l_pre,
                                                         8 + self.n_pre, desc["l_code"], log2n)
            self.seq_break = False
            if seed:
                # slope drift since the tracking-only symbol
                odd = used & (k % 2 != 0)
                even = used & (k % 2 == 0)
                live = [a for a in range(na) if en[a]]
                e_all = int(sum(int((ls_i[odd, a] ** 2 + ls_q[odd, a] ** 2).sum()) >> int(u[a])
                                for a in live))
                a_all = int(sum(int((ls_i[even, a] ** 2 + ls_q[even, a] ** 2).sum()) >> int(u[a])
                                for a in live))
                out.update(self.seed_rate(ls_i, ls_q, gidx, grid, gphase, addr, move_sh,
                                          bexp, log2n, log2g, gsp, preamble_snr(a_all, e_all),
                                          len(live), u))
                if out["seed_kept"]:
                    self.r_rate = out["seed_rate"] & M32
                if out["seed_phase_kept"]:
                    self.p_rate = out["seed_phase"] & M32
            self.n_pre = desc["n_code"]
            self.l_pre = desc["l_code"]
            self.d_pre = desc["d_code"]
            self.have_pre = True
            self.weigh = True
            write = grid != 0
        else:
            # alignment of the stored estimates
            r_pred = (self.r_post + self.r_rate
                      + ((desc["move"] << (32 - log2n)) & M32)) & M32
            p_pred = (self.p_post + self.p_rate) & M32
            dr = [(r_pred - self.lab_r[q]) & M32 for q in range(3)]
            dp = [(p_pred - self.lab_p[q]) & M32 for q in range(3)]
            db = [max(-15, min(15, self.lab_b[q] - bexp)) for q in range(3)]
            theta = np.array([(dp[q] + g * dr[q]) & M32
                              for g, q in zip(grid, gphase)], dtype=np.int64)
            ph10 = ((theta + (1 << 21)) >> 22) & 1023
            c, sn = sincos(ph10)
            wi = self.ram[addr]
            wq = self.ram_q[addr]
            re = wi * c[:, None] - wq * sn[:, None]
            im = wi * sn[:, None] + wq * c[:, None]
            sh = 16 - np.array([db[q] for q in gphase])[:, None]
            ai = _sat((re + (1 << (sh - 1))) >> sh, 16)
            aq = _sat((im + (1 << (sh - 1))) >> sh, 16)
            out["r_pred"], out["p_pred"] = r_pred, p_pred

            pil_g = (gphase == s) & (grid != 0)
            li = ls_i[gidx]
            lq = ls_q[gidx]
            if tf_shift == 0:
                ni, nq = li, lq
            else:
                rnd = 1 << (tf_shift - 1)
                ni = _sat(ai + ((li - ai + rnd) >> tf_shift), 16)
                nq = _sat(aq + ((lq - aq + rnd) >> tf_shift), 16)
            vi = np.where(pil_g[:, None], ni, ai)
            vq = np.where(pil_g[:, None], nq, aq)
            write = pil_g if upd_ok else np.zeros_like(pil_g)

            # pilot statistics
            sel = np.nonzero(pil_g)[0]
            ei = li[sel] - ai[sel]
            eq = lq[sel] - aq[sel]
            e_sum = [int(v) for v in (ei * ei + eq * eq).sum(axis=0)]
            a_sum = [int(v) for v in (li[sel] ** 2 + lq[sel] ** 2).sum(axis=0)]
            zi = ((li[sel] * ai[sel] + lq[sel] * aq[sel]) >> u[None, :]).sum(axis=1)
            zq = ((lq[sel] * ai[sel] - li[sel] * aq[sel]) >> u[None, :]).sum(axis=1)
            sp_re, sp_im = int(zi.sum()), int(zq.sum())
            ti = _sat((zi + (1 << (ZT_SHIFT - 1))) >> ZT_SHIFT, 18)
            tq = _sat((zq + (1 << (ZT_SHIFT - 1))) >> ZT_SHIFT, 18)
            sd_re = sd_im = 0
            pk = grid[sel]
            lag = dsp << max(0, log2n - log2g - 5)
            pos = {int(kv): m for m, kv in enumerate(pk)}
            for m, kv in enumerate(pk):
                prev = pos.get(int(kv) - lag)
                if prev is None:
                    continue
                sd_re += int(ti[m] * ti[prev] + tq[m] * tq[prev])
                sd_im += int(tq[m] * ti[prev] - ti[m] * tq[prev])
            n_stat = len(sel)

        vi = np.array(vi)
        vq = np.array(vq)
        if pre or upd_ok:
            wsel = np.nonzero(write)[0]
            self.ram[addr[wsel]] = vi[wsel]
            self.ram_q[addr[wsel]] = vq[wsel]

        # frequency interpolation with the timing slope removed
        r_itp = 0 if pre else r_pred
        ui = np.nonzero(kind != KIND_GUARD)[0]
        kv = k[ui]
        f = kv & (gsp - 1)
        left = kv - f
        kind_i = stencil_kind(left >> log2g, ku >> log2g)
        rel = np.array(STENCILS)[kind_i]
        il = ((left + ku) >> log2g)[:, None] + rel
        il = np.clip(il, 0, len(grid) - 1)
        wt = WEIGHT_T[(kind_i << 5) | ((log2g - 1) << 3) | f]
        m = f[:, None] - (rel << log2g)
        theta = (np.abs(m) * r_itp) & M32
        c, sn = sincos(((theta + (1 << 21)) >> 22) & 1023)
        sn = np.where(m < 0, -sn, sn)
        acc_i = np.zeros((ui.size, na), dtype=np.int64)
        acc_q = np.zeros((ui.size, na), dtype=np.int64)
        for tap in range(4):
            ct = c[:, tap, None]
            st = sn[:, tap, None]
            ti = vi[il[:, tap]]
            tq = vq[il[:, tap]]
            ai = (ct * ti - st * tq + (1 << 15)) >> 16
            aq = (st * ti + ct * tq + (1 << 15)) >> 16
            acc_i += wt[:, tap, None] * ai
            acc_q += wt[:, tap, None] * aq
        h[ui, :, 0] = _sat((acc_i + (1 << 15)) >> 16, 16)
        h[ui, :, 1] = _sat((acc_q + (1 << 15)) >> 16, 16)
        out["r_itp"] = r_itp
        out["h"] = h
        out["grid_i"], out["grid_q"] = vi, vq

        # per-symbol results
        if pre:
            odd = used & (k % 2 != 0)
            even = used & (k % 2 == 0)
            e_sum = [int((ls_i[odd, a] ** 2 + ls_q[odd, a] ** 2).sum()) for a in range(na)]
            a_sum = [int((ls_i[even, a] ** 2 + ls_q[even, a] ** 2).sum()) for a in range(na)]
            n_stat = int(np.count_nonzero(even))
            ln = log2_q10(n_stat)
            self.lam = [_wrap(log2_q10(e_sum[a]) - ln, 20) for a in range(na)]
            # slope between even neighbours, the pair across subcarrier 0 skipped
            ev = np.nonzero(even)[0]
            ev = ev[1:][np.diff(k[ev]) == 2]
            cr = ((ls_i[ev] * ls_i[ev - 2] + ls_q[ev] * ls_q[ev - 2]) >> u[None, :]).sum()
            cq = ((ls_q[ev] * ls_i[ev - 2] - ls_i[ev] * ls_q[ev - 2]) >> u[None, :]).sum()
            _, ang_s, _ = angle_of(int(cr), int(cq))
            r_zero = (ang_s << 7) & M32
            self.r_post = r_zero
            self.p_post = 0
            self.lab_r = [r_zero] * 3
            out["r_zero"] = r_zero
            self.lab_p = [0, 0, 0]
            self.lab_b = [bexp] * 3
            self.lab_v = [65536] * 3
            es = sum(e_sum[a] >> int(u[a]) for a in range(na) if en[a])
            asum = sum(a_sum[a] >> int(u[a]) for a in range(na) if en[a])
            snr_l2 = log2_q10(asum) - log2_q10(es) if es else None
        elif not upd_ok:
            self.r_post = r_pred
            self.p_post = p_pred
            out["snr"] = SNR_NONE
            return out
        else:
            mag_p, ang_p, sh_p = angle_of(sp_re, sp_im)
            _, ang_d, _ = angle_of(sd_re, sd_im)
            e_p = (ang_p << 8) & M32
            e_r = ((ang_d * 21846) >> (8 + log2g + max(0, log2n - log2g - 5))) & M32
            e_p_s = _wrap(e_p, 32)
            e_r_s = _wrap(e_r, 32)
            v_old = self.lab_v[s]
            shares = [e_sum[a] >> int(u[a]) for a in range(na) if en[a]]
            es = sum(shares)
            use_t = usable_term(mag_p, sh_p, v_old, es, max(shares, default=0), n_stat, sum(en))
            usable = use_t >= Q_USE
            if usable:
                self.r_post = (r_pred + (e_r_s >> TRACK_KP)) & M32
                self.p_post = (p_pred + (e_p_s >> TRACK_KP)) & M32
                self.r_rate = (self.r_rate + (e_r_s >> TRACK_KI)) & M32
                self.p_rate = (self.p_rate + (e_p_s >> TRACK_KI)) & M32
            else:
                self.r_post = r_pred
                self.p_post = p_pred
            self.lab_r[s] = self.r_post
            self.lab_p[s] = self.p_post
            self.lab_b[s] = bexp
            if tf_shift == 0:
                v_new = 65536
            else:
                v_new = (v_old - (v_old >> (tf_shift - 1)) + (v_old >> (2 * tf_shift))
                         + (65536 >> (2 * tf_shift)))
            self.lab_v[s] = v_new
            ln = log2_q10(n_stat) + log2_q10(65536 + v_old) - 16384
            for a in range(na):
                meas = log2_q10(e_sum[a]) - ln
                self.lam[a] = _wrap(self.lam[a] + ((meas - self.lam[a]) >> NOISE_KS), 20)
            if es == 0:
                snr_l2 = None
            else:
                snr_l2 = (log2_q10(mag_p) + 1024 * sh_p - LOG2_K
                          + log2_q10(65536 + v_old) - 16384 - log2_q10(es))
                if mag_p == 0:
                    snr_l2 = -(1 << 30)
            out.update(e_phase=e_p_s, e_rate=e_r_s, ang_p=ang_p, ang_d=ang_d,
                       sp=(sp_re, sp_im), sd=(sd_re, sd_im), use_t=use_t, usable=usable)

        # combined gain exponent for the next symbol
        ln = log2_q10(n_stat)
        t = [log2_q10(a_sum[a]) - ln - max(self.lam[a], lam_floor)
             for a in range(na) if en[a]]
        if pre:
            self.sig = [log2_q10(a_sum[a]) - ln - max(self.lam[a], lam_floor) >= T_MIN
                        for a in range(na)]
        n_en = len(t)
        if n_en:
            clog = (n_en - 1).bit_length()
            self.g_exp = max(-24, min(24, G_TARGET - (max(t) >> 10) - clog))
        else:
            self.g_exp = 0
        self.w_ok = True
        if snr_l2 is None:
            out["snr"] = 32767
        else:
            out["snr"] = int(_sat((snr_l2 * DB_PER_L2 + 512) >> 10, 16))
        out["e_sum"], out["a_sum"], out["n_stat"] = e_sum, a_sum, n_stat
        return out

    # -------------------------------------------------------------------------
    def follow_record(self, desc, pre, move_sh):
        """Sequence check of the seed record; True when a preamble may seed from it.

        Every symbol after the record must carry the next sequence number. A
        preamble clears the record, any other symbol adds its move to M.
        """
        seq = desc["seq"] & SEQ_MASK
        in_step = seq == self.train_expect
        if pre:
            seed = (self.train_valid and in_step and seq == self.train_target
                    and desc["n_code"] == self.train_n and desc["l_code"] == self.train_l
                    and desc["d_code"] == self.train_d)
            self.train_valid = False
            return seed
        self.train_valid = self.train_valid and in_step
        self.train_expect = (self.train_expect + 1) & SEQ_MASK
        self.train_moves = (self.train_moves + move_sh) & M32
        return False

    def train_symbol(self, desc, r, abort, n, log2g, ku, gsp, bexp):
        """Tracking-only symbol: store the pilots, emit nothing."""
        if abort:
            return dict(train=True, snr=None, seq=desc["seq"])
        j = desc["sym"]
        s = mod3(j - 1)
        ref = self.reference(n)
        ls_i = _sat(ref[:, None] * r[:, :, 0].astype(np.int64), 16)
        ls_q = _sat(ref[:, None] * r[:, :, 1].astype(np.int64), 16)
        grid = np.arange(-ku, ku + 1, gsp)
        gphase = np.mod(grid >> log2g, 3)
        addr = (grid >> log2g) & (self.depth - 1)
        sel = np.nonzero((gphase == s) & (grid != 0))[0]
        gidx = grid[sel] + n // 2
        self.ram[addr[sel]] = ls_i[gidx]
        self.ram_q[addr[sel]] = ls_q[gidx]
        dist = (desc["k"] + 1 - j) & 0xFF
        self.train_valid = dist in (1, 2, 4)
        self.train_shift = {1: 0, 2: 1, 4: 2}.get(dist, 0)
        self.train_stagger = s
        self.train_n = desc["n_code"]
        self.train_l = desc["l_code"]
        self.train_d = desc["d_code"]
        self.train_bexp = bexp
        self.train_moves = 0
        self.train_target = (desc["seq"] + dist) & SEQ_MASK
        self.train_expect = (desc["seq"] + 1) & SEQ_MASK
        return dict(train=True, snr=None, seq=desc["seq"])

    def seed_rate(self, ls_i, ls_q, gidx, grid, gphase, addr, move_sh, bexp, log2n,
                  log2g, gsp, snr, antennas, u):
        """Rate seeds from the stored pilots and the preamble, and the gate decisions."""
        dr = (self.train_moves + move_sh) & M32
        # only angles are used, so the stored value is never scaled up
        db = max(-15, min(0, self.train_bexp - bexp))
        sel = np.nonzero((gphase == self.train_stagger) & (grid != 0))[0]
        theta = np.array([(int(g) * dr) & M32 for g in grid[sel]], dtype=np.int64)
        ph10 = ((theta + (1 << 21)) >> 22) & 1023
        c, sn = sincos(ph10)
        wi = self.ram[addr[sel]]
        wq = self.ram_q[addr[sel]]
        sh = 16 - db
        ai = _sat((wi * c[:, None] - wq * sn[:, None] + (1 << (sh - 1))) >> sh, 16)
        aq = _sat((wi * sn[:, None] + wq * c[:, None] + (1 << (sh - 1))) >> sh, 16)
        li = ls_i[gidx[sel]]
        lq = ls_q[gidx[sel]]
        zi = ((li * ai + lq * aq) >> u[None, :]).sum(axis=1)
        zq = ((lq * ai - li * aq) >> u[None, :]).sum(axis=1)
        ti = _sat((zi + (1 << (ZT_SHIFT - 1))) >> ZT_SHIFT, 18)
        tq = _sat((zq + (1 << (ZT_SHIFT - 1))) >> ZT_SHIFT, 18)
        extra = seed_lag_extra(log2n, log2g, self.train_shift, self.log2_nmax)
        lag = 3 * gsp << (max(0, log2n - log2g - 5) + extra)
        pk = grid[sel]
        pos = {int(kv): m for m, kv in enumerate(pk)}

        sd_re = sd_im = power = 0
        pairs = 0
        for m, kv in enumerate(pk):
            prev = pos.get(int(kv) - lag)
            if prev is None:
                continue
            sd_re += int(ti[m] * ti[prev] + tq[m] * tq[prev])
            sd_im += int(tq[m] * ti[prev] - ti[m] * tq[prev])
            power += int(ti[m] ** 2 + tq[m] ** 2 + ti[prev] ** 2 + tq[prev] ** 2)
            pairs += 1
        mag_d, ang_d, norm_d = angle_of(sd_re, sd_im)
        e_r = _wrap(((ang_d * 21846) >> (8 + log2g + max(0, log2n - log2g - 5))) & M32, 32)
        e_r >>= extra
        rate = e_r >> self.train_shift

        # S/N gate, pair power and plausibility bound; a zero Sd seeds nothing
        pair = pair_term(mag_d, norm_d, power)
        if snr is None or mag_d == 0:
            gate = dict(seed_floor=snr is not None and snr >= S_FLOOR, seed_gate=False)
        else:
            gate = seed_gate(snr, pairs, antennas, ang_d, self.train_shift + extra, pair)
        bound = rate_bound(log2n)
        plausible = -bound < rate < bound
        kept = gate["seed_gate"] and plausible

        # common-phase change with the slope change removed to first order
        z0_re, z0_im = int(zi.sum()), int(zq.sum())
        z1_re = int((pk * ti).sum())
        z1_im = int((pk * tq).sum())
        c = (e_r * TWO_PI_Q13) >> 16
        u_re = (z0_re << Z0_SCALE) + c * z1_im
        u_im = (z0_im << Z0_SCALE) - c * z1_re
        _, beta, _ = angle_of(u_re, u_im)
        phase = ((beta << 8) >> self.train_shift) & M32

        # common-phase gate, independent of the slope decision
        limit = PHASE_SEED_LIMIT[log2n - 8]
        in_range = -limit <= e_r <= limit
        points = len(sel)
        if snr is None:
            phase_gate = dict(seed_phase_gate=False)
        else:
            phase_gate = phase_seed_gate(snr, points, antennas, beta, self.train_shift)
        phase_floor = snr is not None and snr >= S_FLOOR_P
        phase_kept = phase_floor and plausible and in_range and phase_gate["seed_phase_gate"]
        return dict(seed_rate=rate, seed_phase=_wrap(phase, 32), seed_e=e_r, seed_angle=ang_d,
                    seed_beta=beta, seed_pairs=pairs, seed_lag=lag, seed_power=power,
                    seed_pair_term=pair, seed_points=points, seed_snr=snr,
                    seed_plausible=plausible, seed_in_range=in_range, seed_kept=kept,
                    seed_phase_floor=phase_floor,
                    seed_phase_kept=phase_kept, **gate, **phase_gate)

    # -------------------------------------------------------------------------
    @staticmethod
    def reference(n):
        state = 0x7FF
        out = np.zeros(n, dtype=np.int64)
        for m in range(n):
            f = ((state >> 10) ^ (state >> 8)) & 1
            out[m] = 1 - 2 * f
            state = ((state << 1) | f) & 0x7FF
        return out
