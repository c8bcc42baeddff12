# =============================================================================
# sbc.py : bit-exact model of the subblock correlator
# =============================================================================
"""Estimates of the subblock correlator from a sample stream and a list of
regions, following the correlator section of the specification. Only NumPy
is used, so the module imports on its own."""

import math
from dataclasses import dataclass, field

import numpy as np

# -----------------------------------------------------------------------------
# Widths
# -----------------------------------------------------------------------------
MAN_W = 16
CFO_W = 50
CFO_IN_W = 18
HIST_DEPTH = 16
SHIFT_OUT = 15       # antenna shift that leaves the antenna out
TIME_MOD = 1 << 32
FLOOR_SCALE = 4

# -----------------------------------------------------------------------------
# Arithmetic helpers
# -----------------------------------------------------------------------------


def wrap(value, width):
    """Two's complement wrap of an integer to width bits."""
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def time_diff(a, b):
    """a - b on the time base, as a signed 32-bit number."""
    return wrap(a - b, 32)


def normalize(values, width):
    """Shared-exponent normalization to width-bit signed mantissas."""
    top = -1
    for v in values:
        u = v if v >= 0 else ~v
        if u:
            top = max(top, u.bit_length() - 1)
    exp = max(0, top - (width - 2))
    return [v >> exp for v in values], exp


def leading_one(u):
    """16-bit mantissa with a leading one and signed exponent, or (0, 0)."""
    if u == 0:
        return 0, 0
    b = u.bit_length()
    m = u >> (b - 16) if b >= 16 else u << (16 - b)
    return m, b - 16


def greater(a, b):
    """Metric of position a strictly greater than that of position b."""
    (na, xna), (da, xda) = a
    (nb, xnb), (db, xdb) = b
    p1 = na * db
    p2 = nb * da
    d = (xna + xdb) - (xnb + xda)
    if d >= 2:
        return True
    if d == 1:
        return 2 * p1 > p2
    if d == 0:
        return p1 > p2
    if d == -1:
        return p1 > 2 * p2
    return False


def coefficient(triple):
    """num = |C|^2 and den = P1·P2 of a triple on its 16-bit mantissas."""
    (cr, ci, p1, p2), _ = normalize(list(triple), MAN_W)
    return cr * cr + ci * ci, p1 * p2


def scaled_at_least(a, b):
    """a >= b for values (mantissa, exponent) standing for m·2^x."""
    (ma, xa), (mb, xb) = a, b
    if xa >= xb:
        return ma << (xa - xb) >= mb
    return ma >= mb << (xb - xa)


def test_level(num, den, level, ref=None):
    """Threshold test of (num, den) at level: absolute without a reference,
    relative to the reference coefficient Nr/Dr with one."""
    if den <= 0:
        return False
    if ref is None:
        return (num << 16) >= level * den
    (nr, xnr), (dr, xdr) = ref
    mn, xn = leading_one(num)
    md, xd = leading_one(den)
    return scaled_at_least((mn * dr, 16 + xn + xdr), (level * nr * md, xnr + xd))


def passes(triple, thresh, ref=None):
    """Threshold test of a triple at T^2 (times the reference coefficient)."""
    return test_level(*coefficient(triple), thresh, ref)


def guard_level(thresh):
    return 2 * thresh - (1 << 16)


def near(triple, thresh, ref=None):
    """Coefficient at or above the guard level 2·T^2 - 1 (relative with ref)."""
    return test_level(*coefficient(triple), guard_level(thresh), ref)


def below_floor(ref):
    """Reference coefficient Nr/Dr below 1/4."""
    (nr, xnr), (dr, xdr) = ref
    return not scaled_at_least((nr, xnr + 2), (dr, xdr))


def guarded_sum(sums, j, thresh, ref=None):
    """S'(j-1) + S(j) + S'(j+1), a neighbour below the guard level replaced by S(j)."""
    left = sums[j - 1] if near(sums[j - 1], thresh, ref) else sums[j]
    right = sums[j + 1] if near(sums[j + 1], thresh, ref) else sums[j]
    return tuple(a + b + c for a, b, c in zip(left, sums[j], right))


def blend_step(sums, k, thresh, ref=None):
    """Smallest q of 1, 2 and 3 for which (4 - q)·S(k-1) + q·S(k) passes the
    threshold test, or 4 when none does."""
    for q in (1, 2, 3):
        blend = tuple((4 - q) * a + q * b for a, b in zip(sums[k - 1], sums[k]))
        if passes(blend, thresh, ref):
            return q
    return 4


def isi_end(sums, offsets, b, k, last, thresh, ref=None):
    """ISI end from the first confirmed position k and the run end: the crossing between positions k - 1 and k in steps of B/8,
    moved by B/2 to the centre of the subblock, or o(last) when no position
    before the run end is confirmed."""
    if k >= last:
        return offsets[last]
    return offsets[k] + blend_step(sums, k, thresh, ref) * b // 8


def confirmed_crossing(sums, thresh, ref=None):
    """First j above the threshold whose guarded three-position sum passes as
    well, or len(sums) when none does."""
    for j in range(1, len(sums) - 1):
        if passes(sums[j], thresh, ref) and passes(guarded_sum(sums, j, thresh, ref), thresh, ref):
            return j
    return len(sums)


# -----------------------------------------------------------------------------
# Vectoring CORDIC (pipelined CORDIC section of the specification)
# -----------------------------------------------------------------------------
ANGLE_W = 16
Z_GUARD = 3
X_GUARD = 3
STAGES = 16
ZW = ANGLE_W + Z_GUARD


def _atan_z(i):
    q31 = int(round(math.atan(2.0 ** -i) / math.pi * 2 ** 31))
    return (q31 + (1 << (31 - ZW))) >> (32 - ZW)


ATAN_Z = [_atan_z(i) for i in range(STAGES)]


def cordic_angle(x, y):
    """Vectoring angle of (x, y) in units of pi/2^15."""
    xs = x << X_GUARD
    ys = y << X_GUARD
    if x < 0:
        xs, ys = -xs, -ys
        z = -(1 << (ZW - 1))
    else:
        z = 0
    for i in range(STAGES):
        if ys < 0:
            xs, ys, z = xs - (ys >> i), ys + (xs >> i), z - ATAN_Z[i]
        else:
            xs, ys, z = xs + (ys >> i), ys - (xs >> i), z + ATAN_Z[i]
        z = wrap(z, ZW)
    z = wrap(z + (1 << (Z_GUARD - 1)), ZW)
    return wrap(z >> Z_GUARD, ANGLE_W)


# -----------------------------------------------------------------------------
# Regions and estimates
# -----------------------------------------------------------------------------


@dataclass
class Region:
    start: int
    end: int
    sched: int
    ncode: int
    lcode: int
    bcode: int
    seq: int = 0
    tag: int = 0
    first: bool = False

    @property
    def n(self):
        return 256 << self.ncode

    @property
    def l(self):
        return 8 * self.lcode

    @property
    def b(self):
        return 8 << self.bcode


@dataclass
class Estimate:
    seq: int
    tag: int
    max: int
    isi: int
    end: int
    noisi: bool
    cfo_ok: bool
    cfo_inc: int
    rho: list = field(default_factory=list, repr=False)
    offsets: list = field(default_factory=list, repr=False)
    crossing: int = field(default=0, repr=False)
    cfo_sum: tuple = field(default=(0, 0), repr=False)
    energy: tuple = field(default=(0, 0), repr=False)
    ref: tuple = field(default=None, repr=False)
    sums: list = field(default_factory=list, repr=False)

    def key(self):
        return (self.seq, self.tag, self.max, self.isi, self.end,
                int(self.noisi), int(self.cfo_ok), self.cfo_inc)


def clamp_avg(avg):
    return min(max(avg, 1), HIST_DEPTH)


class Sbc:
    """Correlator state across regions: history, its key and the plateau
    reference taken from acquisition."""

    def __init__(self, num_ant, log2_nmax):
        self.num_ant = num_ant
        self.j_max = (1 << log2_nmax) // 16 + 7
        self.ref = None
        self.shifts = [0] * num_ant
        self.empty()

    def empty(self):
        self.key = None
        self.stored = []

    def reset(self):
        """Reset or loss of lock: history, reference and shift vector emptied."""
        self.empty()
        self.ref = None
        self.shifts = [0] * self.num_ant

    def take_reference(self, ref, shifts=None):
        """Plateau reference ((Nr mantissa, exponent), (Dr mantissa, exponent))
        and antenna shift vector for the regions started from now on."""
        self.ref = ref
        self.shifts = list(shifts) if shifts is not None else [0] * self.num_ant

    # -------------------------------------------------------------------------
    # Triples of one region
    # -------------------------------------------------------------------------
    def triples(self, stream, rgn, ant_en):
        """Normalized triples (list of (Cr, Ci, P1, P2) values m·2^E)."""
        i_arr, q_arr, t0 = stream
        half = rgn.b // 2
        length = time_diff(rgn.end, rgn.start)
        halves = length // half
        base = time_diff(rgn.start, t0)
        idx = base + np.arange(halves * half)
        # every term of antenna a is (v + 2^(u-1)) >> u, and u = 15 leaves it out
        u = np.array(self.shifts, dtype=np.int64)
        mask = np.array([(ant_en >> a) & 1 for a in range(self.num_ant)],
                        dtype=np.int64) * (u != SHIFT_OUT)
        rnd = np.where(u > 0, 1 << np.maximum(u - 1, 0), 0) * mask
        xi = i_arr[idx] * mask
        xq = q_arr[idx] * mask
        yi = i_arr[idx + rgn.n] * mask
        yq = q_arr[idx + rgn.n] * mask
        cr = ((xi * yi + xq * yq + rnd) >> u).sum(axis=1)
        ci = ((xq * yi - xi * yq + rnd) >> u).sum(axis=1)
        e1 = ((xi * xi + xq * xq + rnd) >> u).sum(axis=1)
        e2 = ((yi * yi + yq * yq + rnd) >> u).sum(axis=1)
        hs = [np.add.reduceat(v, np.arange(0, halves * half, half))
              for v in (cr, ci, e1, e2)]
        out = []
        for j in range(halves - 1):
            raw = [int(h[j]) + int(h[j + 1]) for h in hs]
            mant, exp = normalize(raw, MAN_W)
            out.append(tuple(m << exp for m in mant))
        return out

    # -------------------------------------------------------------------------
    # Moving average
    # -------------------------------------------------------------------------
    def averaged(self, stream, rgn, avg, ant_en):
        """Triples of the current symbol and running sums S of the region."""
        avg = clamp_avg(avg)
        new = self.triples(stream, rgn, ant_en)
        offset0 = time_diff(rgn.start, rgn.sched)
        length = time_diff(rgn.end, rgn.start)
        if rgn.first or len(new) > self.j_max:
            self.empty()
            return new, new
        key = (rgn.ncode, rgn.lcode, rgn.bcode, avg, offset0, length)
        if key != self.key:
            self.empty()
            self.key = key
        window = (self.stored + [new])[-avg:]
        sums = [tuple(sum(col) for col in zip(*rows)) for rows in zip(*window)]
        self.stored = (self.stored + [new])[-HIST_DEPTH:]
        return new, sums

    # -------------------------------------------------------------------------
    # One region
    # -------------------------------------------------------------------------
    def region(self, stream, rgn, thresh, avg, ant_en, mode=0):
        new, sums = self.averaged(stream, rgn, avg, ant_en)
        return self.evaluate(rgn, new, sums, thresh, clamp_avg(avg), mode)

    def evaluate(self, rgn, new, sums, thresh, avg, mode):
        """Estimate of a region from its sums."""
        count = len(sums)
        offset0 = time_diff(rgn.start, rgn.sched)

        # test of the region's mode
        ref = self.ref if mode else None
        floored = ref is not None and below_floor(ref)

        # maximum
        metrics = []
        rho = []
        for s in sums:
            num, den = coefficient(s)
            metrics.append((leading_one(num), leading_one(den)))
            rho.append(math.sqrt(num / den) if den > 0 else 0.0)
        best = 0
        for j in range(1, count):
            zero_j = metrics[j][0][0] == 0 or metrics[j][1][0] == 0
            zero_b = metrics[best][0][0] == 0 or metrics[best][1][0] == 0
            if not zero_j and (zero_b or greater(metrics[j], metrics[best])):
                best = j

        above = [not floored and passes(s, thresh, ref) for s in sums]
        confirmed = confirmed_crossing(sums, thresh, ref)
        offsets = [offset0 + j * rgn.b // 2 for j in range(count)]
        hits = [j for j in range(count) if above[j]]
        noisi = not hits
        if noisi:
            isi = end = rgn.l
            xr = xi = 0
            current = averaged = 0
            floor_ok = False
        else:
            first, last = hits[0], hits[-1]
            run_end = last
            if mode and confirmed < count:
                limit = offsets[confirmed] + rgn.l - rgn.b // 2
                run_end = max(j for j in hits if offsets[j] <= limit)
            if mode:
                isi = isi_end(sums, offsets, rgn.b, confirmed, run_end, thresh, ref)
            else:
                isi = offsets[min(confirmed, last)]
            end = offsets[run_end] + rgn.b
            xr = sum(new[j][0] for j in range(first, last + 1))
            xi = sum(new[j][1] for j in range(first, last + 1))
            xr, xi = wrap(xr, CFO_W), wrap(xi, CFO_W)

            # energy floor of the current symbol
            current = sum(new[j][3] for j in range(first, last + 1))
            averaged = sum(sums[j][3] for j in range(first, last + 1))
            floor_ok = FLOOR_SCALE * avg * current > averaged
        cfo_ok = floor_ok and (xr != 0 or xi != 0)
        if cfo_ok:
            (nr, ni), _ = normalize([xr, xi], CFO_IN_W)
            angle = cordic_angle(nr, ni)
            cfo_inc = wrap(-angle << (8 - rgn.ncode), 32)
        else:
            cfo_inc = 0
        return Estimate(rgn.seq, rgn.tag, offsets[best] if count else offset0,
                        isi, end, noisi, cfo_ok, cfo_inc, rho, offsets,
                        rgn.l if noisi else offsets[hits[0]], (xr, xi), (current, averaged),
                        self.ref, sums)


def delay_spread(isi, end, l):
    """Delay spread that window control forms from an estimate."""
    return min(l, max(0, isi - min(end - l, 0)))


# -----------------------------------------------------------------------------
# Taps
# -----------------------------------------------------------------------------


def tap_lags(times, lock, act_n, starts):
    """Lag N_tap of each group.

    times, lock and act_n are per group; starts lists (group index at which
    the region was strobed, start time, N) in strobe order."""
    lags = np.zeros(len(times), dtype=np.int64)
    pending = []
    nxt = 0
    lag = act_n[0]
    was_locked = False
    for g, t in enumerate(times):
        while nxt < len(starts) and starts[nxt][0] < g:
            pending.append(starts[nxt][1:])
            nxt += 1
        if was_locked and not lock[g]:
            pending = []
        if pending and time_diff(t, pending[0][0]) >= 0:
            if lock[g]:
                lag = pending[0][1]
            pending.pop(0)
        if not lock[g]:
            lag = act_n[g]
        lags[g] = lag
        was_locked = lock[g]
    return lags
