# =============================================================================
# loop_model.py : closed-loop model of acquisition, correlator and NCO
# =============================================================================
"""The unit models of the input stage, acquisition, correlator and window
control, run as one loop over a played stimulus. With the release rules it
gives the RTL's estimates, increments and windows bit for bit on the listed
noisy-antenna case (make study-weights-rtl). The group offsets below were
read off that case and hold for one group per four cycles without gaps."""

import os
import sys
from dataclasses import dataclass, field

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
for _sub in ("unit/acq", "unit/win", "unit/cordic", "model"):
    _path = os.path.join(HERE, "..", _sub)
    if _path not in sys.path:
        sys.path.insert(0, _path)

import acq_model as am  # noqa: E402
import cordic_model  # noqa: E402
import win_model as wm  # noqa: E402
from vzmodel import sbc as sbcm  # noqa: E402

# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------
MASK32 = (1 << 32) - 1
GAIN_COMP = 79594
DC_FRAC = 19
SEARCH_GEAR = 6
SAMPLE_MAX = (1 << 15) - 1

# Group offsets of the hardware, measured on the RTL (probe_combining.py)
RESTART_AFTER_HOLD = 8   # acquisition restart, groups after the DC hold of 2N from reset
# first group read at a locked gear after the run end, by antenna count
LOCK_AFTER_END = {2: 18, 4: 19}
FOUND_AFTER_END = 11     # TD time of acq_found after the group that ends a run
BOUND_STEP = 7           # first group stepped with a new increment, after the bound


def sat16(v):
    return np.clip(v, -SAMPLE_MAX - 1, SAMPLE_MAX)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
@dataclass
class Settings:
    num_ant: int = 2
    log2_nmax: int = 11
    ant_en: int = 3
    dc_shift: int = 14
    cfo_shift: int = 4
    acq_thresh: int = 0x4000
    acq_plateau: int = 16
    sbc_thresh: int = 0xF0A4
    sbc_mode: int = 1
    sbc_avg: int = 4
    backoff: int = 8
    hyst: int = 2
    tag: int = 1
    # antenna weights: None, a WeightRule or fixed shifts (32 or more leaves
    # the antenna out); the CFO sum may take other weights than the timing
    acq_weights: object = None
    sbc_weights: object = None
    sbc_cfo_weights: object = "same"
    sbc_round: bool = False
    dc_share: str = "total"
    chest_from: int = 0
    weight_lag: int = 3
    # chest shifts from the model chain, for the rule "chest"
    chest_shifts: list = field(default_factory=list)


# -----------------------------------------------------------------------------
# Input stage
# -----------------------------------------------------------------------------
def dc_remove(x_i, x_q, ant_en, shift, ncode, lock_group):
    """Samples after DC removal, per group and antenna, saturated to 16 bits.

    The gear is the search gear until lock_group, whose slot-0 read cycle is
    the first one with the lock; antenna 0 reads the gear before that
    group's schedule step, the later antennas the gear after it.
    """
    num_ant, groups = x_i.shape
    low = min(shift, SEARCH_GEAR)
    before = np.full(groups, low, dtype=np.int64)
    after = np.full(groups, low, dtype=np.int64)
    if lock_group is not None:
        gear, dwell = low, (1 << (low + ncode)) - 1
        for j in range(lock_group, groups):
            before[j] = gear
            if gear < shift:
                if dwell == 0:
                    gear += 1
                    dwell = (1 << (gear + ncode)) - 1
                else:
                    dwell -= 1
            after[j] = gear
    y_i = np.zeros((num_ant, groups), dtype=np.int64)
    y_q = np.zeros((num_ant, groups), dtype=np.int64)
    for a in range(num_ant):
        if not (ant_en >> a) & 1:
            continue
        gears = before if a == 0 else after
        acc_i = acc_q = 0
        xi, xq = x_i[a].tolist(), x_q[a].tolist()
        oi, oq = y_i[a], y_q[a]
        for j in range(groups):
            vi, vq = xi[j], xq[j]
            if shift == 0:
                oi[j], oq[j] = vi, vq
                continue
            wi = vi - (acc_i >> DC_FRAC)
            wq = vq - (acc_q >> DC_FRAC)
            if not (vi in (SAMPLE_MAX, -SAMPLE_MAX - 1) or vq in (SAMPLE_MAX, -SAMPLE_MAX - 1)):
                s = int(gears[j]) + ncode
                acc_i += wi << (DC_FRAC - s)
                acc_q += wq << (DC_FRAC - s)
            oi[j], oq[j] = wi, wq
    return sat16(y_i), sat16(y_q)


def derotate(y_i, y_q, angles):
    """CORDIC rotation of every antenna's samples by the group angles."""
    num_ant, groups = y_i.shape
    ang = np.tile(angles, num_ant)
    ox, oy, _ = cordic_model.cordic(y_i.reshape(-1), y_q.reshape(-1), ang,
                                    np.ones(ang.size, dtype=bool), 18, 16, 16)
    out_i = sat16((ox.astype(np.int64) * GAIN_COMP + (1 << 16)) >> 17)
    out_q = sat16((oy.astype(np.int64) * GAIN_COMP + (1 << 16)) >> 17)
    return out_i.reshape(num_ant, groups), out_q.reshape(num_ant, groups)


class Nco:
    """Increment per group and the derotated stream, computed on demand."""

    def __init__(self, y_i, y_q):
        self.y_i, self.y_q = y_i, y_q
        groups = y_i.shape[1]
        self.inc = np.zeros(groups, dtype=np.int64)
        self.td_i = np.zeros_like(y_i)
        self.td_q = np.zeros_like(y_q)
        self.done = 0
        self.psi = 0

    def set_from(self, group, inc):
        """Increment in force for the steps of groups from group on."""
        if group < self.done:
            raise ValueError(f"increment change at {group} behind the stream at {self.done}")
        self.inc[group:] = inc & MASK32

    def upto(self, end):
        end = min(end, self.inc.size)
        if end <= self.done:
            return
        steps = self.inc[self.done:end]
        offsets = np.concatenate([[0], np.cumsum(steps)[:-1]])
        psi = (self.psi - offsets) & MASK32
        angles = np.array([signed(int(p) >> 16, 16) for p in psi], dtype=np.int64)
        seg = slice(self.done, end)
        self.td_i[:, seg], self.td_q[:, seg] = derotate(self.y_i[:, seg], self.y_q[:, seg],
                                                        angles)
        self.psi = int((self.psi - int(np.sum(steps))) & MASK32)
        self.done = end


# -----------------------------------------------------------------------------
# Acquisition sums, with optional antenna weights
# -----------------------------------------------------------------------------
def antenna_sums(td_i, td_q, n, start, stop):
    """Per-antenna window sums P, E_cur, E_half and D for groups start to stop.

    Exact sums over the last N/2 groups; start must lie N groups after any
    group whose taps are not yet defined.
    """
    half = n // 2
    idx = np.arange(start - half + 1, stop)
    ci, cq = td_i[:, idx], td_q[:, idx]
    hi, hq = td_i[:, idx - half], td_q[:, idx - half]
    terms = [ci * hi + cq * hq, cq * hi - ci * hq, ci * ci + cq * cq, hi * hi + hq * hq,
             ci, cq, hi, hq]
    out = []
    for t in terms:
        c = np.concatenate([np.zeros((t.shape[0], 1), dtype=np.int64), np.cumsum(t, axis=1)],
                           axis=1)
        out.append(c[:, half:] - c[:, :-half])
    return out  # each (num_ant, stop - start)


LOG_TABLE = np.array([int(round(1024 * np.log2(1 + (i + 0.5) / 64))) for i in range(64)],
                     dtype=np.int64)


def log2_array(x):
    """L2 of the estimator, 1024·(leading one) + LT(next six bits), L2(0) = 0."""
    x = np.asarray(x, dtype=np.int64)
    top = am.bitlen(x) - 1
    index = np.where(top >= 6, x >> np.maximum(top - 6, 0), x << np.maximum(6 - top, 0)) & 63
    return np.where(x > 0, 1024 * top + LOG_TABLE[index], 0)


def magnitude(re, im):
    """|P| within -3 % and +7 %: the larger part plus 3/8 of the smaller."""
    big = np.maximum(np.abs(re), np.abs(im))
    small = np.minimum(np.abs(re), np.abs(im))
    return big + (small >> 2) + (small >> 3)


@dataclass(frozen=True)
class WeightRule:
    """Weight shift rule of the per-antenna acquisition sums.

    form "snr" weighs an antenna by |P|/(E² - |P|²), the ratio of the mean
    to the variance of its correlation product, and "noise" by 1/(E - |P|).
    floor is F: every inverse weight is floored at 2^-F of twice the largest
    energy of the enabled antennas. energy "mean" takes E = (E_cur + E_half)/2,
    "max" takes R. In the form "snr", p_floor c floors |P| at E·2^-c, and
    debias subtracts E·2^-h from |P|, h = floor((log2 N - 1)/2), which is
    the rms of |P| on noise alone over N/2 groups or up to 1.4 times it.
    rest k floors the debiased |P| at E·2^-(h + k), so that antennas without
    a visible signal keep weights in the ratio of their noise. relative r
    instead places every antenna without a visible signal r steps below the
    antenna of largest weight among those with one, and weighs by 1/E alone
    when no antenna shows a signal.
    """
    form: str = "snr"
    floor: int = 10
    nearest: bool = False
    energy: str = "mean"
    p_floor: object = None
    debias: bool = False
    rest: object = None
    relative: object = None
    hold: bool = False
    lag: object = None
    out: object = None

    def label(self):
        extra = "" if self.p_floor is None else f" |P|>=E/2^{self.p_floor}"
        extra += " debiased" if self.debias else ""
        extra += "" if self.rest is None else f" rest h+{self.rest}"
        extra += "" if self.relative is None else f" relative {self.relative}"
        extra += " held" if self.hold else ""
        extra += "" if self.lag is None else f" lag {self.lag}"
        extra += "" if self.out is None else f" out {self.out}"
        return (f"{self.form:5s} F {self.floor:2d} {'nearest' if self.nearest else 'down':7s} "
                f"{self.energy:4s}{extra}")


def weight_shifts(pr, pi, ec, eh, rule, enabled, n=256):
    """Weight shifts (num_ant, groups) from the per-antenna sums of each group.

    The inverse weight of an antenna is formed on mantissas with its own
    shift s and taken as a difference of logarithms: (E² - |P|²)/|P| for the
    form "snr" and (E² - |P|²)/(E + |P|) = E - |P| for "noise". With E the
    mean of the two half energies, E - |P| is half the energy of the
    difference of the two halves once P has turned one onto the other, free
    of signal terms. u(a) counts factors of two against the antenna of the
    largest weight, limited to 15. Antennas without energy and disabled
    antennas keep u = 0.
    """
    e = (ec + eh) >> 1 if rule.energy == "mean" else np.maximum(ec, eh)
    s = np.maximum(0, am.bitlen(e) - am.NORM_W)
    em, prm, pim = e >> s, pr >> s, pi >> s
    v = np.maximum(0, em * em - (prm * prm + pim * pim))
    mag = magnitude(prm, pim)
    if rule.form == "snr":
        if rule.p_floor is not None:
            mag = np.maximum(mag, em >> rule.p_floor)
        if rule.debias:
            h = (int(n).bit_length() - 2) // 2
            mag = np.maximum(0, mag - (em >> h))
            if rule.rest is not None:
                mag = np.maximum(mag, em >> (h + rule.rest))
        level = log2_array(v) - log2_array(mag) + 1024 * s
        # a zero |P| gives no weight: the level lies above every other one
        level = np.where(mag > 0, level, 1 << 40)
        if rule.relative is not None:
            seen = (mag > 0) & (e > 0) & np.array(enabled, dtype=bool)[:, None]
            best = np.where(seen, level, 1 << 40).min(axis=0)
            noise_level = log2_array(em) + 1024 * s
            level = np.where(seen, level,
                             np.where(seen.any(axis=0)[None, :],
                                      best[None, :] + 1024 * rule.relative, noise_level))
    else:
        level = log2_array(v) - log2_array(em + mag) + 1024 * s
    power = log2_array(em) + 1024 * (s + 1)
    live = (e > 0) & np.array(enabled, dtype=bool)[:, None]
    big = np.iinfo(np.int64).max // 4
    floor = np.where(live, power, -big).max(axis=0) - 1024 * rule.floor
    level = np.maximum(level, floor[None, :])
    least = np.where(live, level, big).min(axis=0)
    step = level - least[None, :] + (512 if rule.nearest else 0)
    u = np.minimum(15, step >> 10)
    if rule.out is not None:
        u = np.where(u >= rule.out, 40, u)
    return np.where(live, u, 0)


def dc_flag_per_antenna(sums, n, enabled):
    """DC share of each enabled antenna with energy from its own unweighted
    sums; a group carries DC when any of them reaches 1/8."""
    ec, eh = sums[2], sums[3]
    flag = np.zeros(ec.shape[1], dtype=bool)
    for a in range(ec.shape[0]):
        if not enabled[a]:
            continue
        r = np.maximum(ec[a], eh[a])
        own = am.dc_flag(r, [d[a] for d in sums[4:]], np.full(r.size, n))
        flag |= own & (r > 0)
    return flag


def unweighted_dc(sums, enabled):
    """Sample sums D over the enabled antennas without their weights."""
    keep = np.array(enabled, dtype=bool)[:, None]
    return [np.where(keep, d, 0).sum(axis=0) for d in sums[4:]]


def held(measured, sums, enabled, thresh, lag):
    """Shifts applied group by group: those measured lag groups before, while
    the group lag before was below the threshold or not yet summed, and the
    shifts of the previous group otherwise, so that a run keeps the weights
    of its start."""
    num_ant, count = measured.shape
    keep = [a for a in range(num_ant) if enabled[a]]
    pr, pi, ec, eh = (arr.tolist() for arr in sums[:4])
    out = np.zeros_like(measured)
    above = [False] * count
    current = [0] * num_ant
    for j in range(count):
        if j >= lag and not above[j - lag]:
            current = [int(v) for v in measured[:, j - lag]]
        out[:, j] = current
        c_re = sum(pr[a][j] >> current[a] for a in keep)
        c_im = sum(pi[a][j] >> current[a] for a in keep)
        r = max(sum(ec[a][j] >> current[a] for a in keep),
                sum(eh[a][j] >> current[a] for a in keep))
        if r == 0:
            continue
        sh = max(0, r.bit_length() - am.NORM_W)
        rm, prm, pim = r >> sh, c_re >> sh, c_im >> sh
        x = -((-thresh * rm) >> 16)
        above[j] = prm * prm + pim * pim >= x * x
    return out


def delayed(shifts, lag):
    """Shifts formed at group n applied to group n + lag, zero before."""
    if lag == 0:
        return shifts
    out = np.zeros_like(shifts)
    out[:, lag:] = shifts[:, :-lag]
    return out


def combine(sums, shifts, enabled):
    """Sums over the enabled antennas, antenna a shifted right by u(a) (32 or
    more leaves it out); shifts is (num_ant, groups) or one list for all."""
    u = np.asarray(shifts, dtype=np.int64)
    if u.ndim == 1:
        u = np.repeat(u[:, None], sums[0].shape[1], axis=1)
    keep = (u < 32) & np.array(enabled, dtype=bool)[:, None]
    u = np.minimum(u, 31)
    return [np.where(keep, arr >> u, 0).sum(axis=0) for arr in sums]


# -----------------------------------------------------------------------------
# Loop
# -----------------------------------------------------------------------------
@dataclass
class Event:
    kind: str
    time: int
    data: dict


class Loop:
    def __init__(self, x_i, x_q, cfg, settings):
        self.s = settings
        self.cfg = cfg
        self.x_i, self.x_q = x_i, x_q
        self.num_ant, self.groups = x_i.shape
        self.n, self.l = cfg.n, cfg.l
        self.ncode = cfg.n_code
        self.enabled = [bool((settings.ant_en >> a) & 1) for a in range(self.num_ant)]
        self.events = []

    # ---------------------------------------------------------------- search
    def weighted_sums(self, td_i, td_q, start, stop):
        """Combined sums of groups start to stop and the shifts of each group."""
        sums = antenna_sums(td_i, td_q, self.n, start, stop)
        count = stop - start
        rule = self.s.acq_weights
        if rule is None:
            shifts = np.zeros((self.num_ant, count), dtype=np.int64)
        elif isinstance(rule, (tuple, list)):
            shifts = np.repeat(np.array(rule, dtype=np.int64)[:, None], count, axis=1)
        else:
            measured = weight_shifts(*sums[:4], rule, self.enabled, self.n)
            lag = self.s.weight_lag if rule.lag is None else rule.lag
            if rule.hold:
                shifts = held(measured, sums, self.enabled, self.s.acq_thresh, lag)
            else:
                shifts = delayed(measured, lag)
        comb = combine(sums, shifts, self.enabled)
        return comb, sums, [list(map(int, shifts[:, j])) for j in range(count)]

    def metric_of(self, comb, sums):
        pr, pi, ec, eh = comb[:4]
        r = np.maximum(ec, eh)
        above, prm, pim = am.metric(pr, pi, r, self.s.acq_thresh)
        s = np.maximum(0, am.bitlen(r) - am.NORM_W)
        rm = r >> s
        dc = None
        if self.s.dc_shift and self.s.dc_share == "antenna":
            dc = dc_flag_per_antenna(sums, self.n, self.enabled)
        elif self.s.dc_shift and self.s.dc_share == "both":
            dc = dc_flag_per_antenna(sums, self.n, self.enabled) | \
                am.dc_flag(r, comb[4:], np.full(r.size, self.n))
        elif self.s.dc_shift and self.s.dc_share == "unweighted":
            dc = am.dc_flag(r, unweighted_dc(sums, self.enabled), np.full(r.size, self.n))
        elif self.s.dc_shift:
            dc = am.dc_flag(r, comb[4:], np.full(r.size, self.n))
        return above, prm, pim, rm, dc

    def search(self, td_i, td_q):
        start = 2 * self.n + RESTART_AFTER_HOLD + self.n // 2 - 1
        stop = self.groups
        comb, sums, used = self.weighted_sums(td_i, td_q, start, stop)
        above, prm, pim, rm, dc = self.metric_of(comb, sums)
        times = np.arange(start, stop)
        valid = np.ones(times.size, dtype=bool)
        found, _ = am.run_logic(times, above, valid, prm, pim, rm, self.s.acq_plateau,
                                np.full(times.size, self.n), self.l,
                                np.ones(times.size, dtype=bool), [], dc=dc)
        if not found:
            return None
        f = found[0]
        ref = am.reduced_pair(prm, pim, rm, f["ref_group"])
        return dict(end=int(times[f["index"]]), pre=int(f["pre"]), inc=int(f["inc"]), ref=ref,
                    shifts=used[f["ref_group"]], ref_time=int(times[f["ref_group"]]))

    def check(self, td_i, td_q, sched):
        """Preamble check of a preamble descriptor with scheduled start sched."""
        lo = sched + self.n - 1 - self.n // 16
        hi = sched + self.n - 1 + self.l + self.n // 16
        start = lo - 2 * self.n
        comb, sums, used = self.weighted_sums(td_i, td_q, start, hi + 2)
        above, prm, pim, rm, _ = self.metric_of(comb, sums)
        times = np.arange(start, hi + 2)
        valid = np.ones(times.size, dtype=bool)
        _, results = am.run_logic(times, above, valid, prm, pim, rm, self.s.acq_plateau,
                                  np.full(times.size, self.n), self.l,
                                  np.zeros(times.size, dtype=bool), [(0, lo, hi)])
        if not results:
            return None
        res = results[0]
        if not res["ok"]:
            return dict(ok=False, end=hi + 1)
        k = am.reference_group(prm, pim, rm, res["window"])
        return dict(ok=True, end=hi + 1, ref=am.reduced_pair(prm, pim, rm, k),
                    shifts=used[k], ref_time=int(times[k]))

    # ---------------------------------------------------------------- run
    def run(self):
        s, cfg = self.s, self.cfg
        n = self.n
        # search on the stream at the search gear, derotated by angle 0
        y_i, y_q = dc_remove(self.x_i, self.x_q, s.ant_en, s.dc_shift, self.ncode, None)
        td0_i, td0_q = derotate(y_i, y_q, np.zeros(self.groups, dtype=np.int64))
        found = self.search(td0_i, td0_q)
        if found is None:
            return None
        self.events.append(Event("found", found["end"] + FOUND_AFTER_END, found))
        lock_group = found["end"] + LOCK_AFTER_END[self.num_ant]
        y_i, y_q = dc_remove(self.x_i, self.x_q, s.ant_en, s.dc_shift, self.ncode, lock_group)
        nco = Nco(y_i, y_q)
        self.nco = nco

        # increment control
        coarse = found["inc"] & MASK32
        integ = 0
        gate = False
        load_time = None
        pending_load = True

        # correlator and its reference with the weight shifts that go with it
        corr = sbcm.Sbc(self.num_ant, self.s.log2_nmax)
        corr_cfo = sbcm.Sbc(self.num_ant, self.s.log2_nmax)
        refs = [(found["end"] + FOUND_AFTER_END, found["ref"], found["shifts"])]

        wcfg = wm.Cfg(n=cfg.n_code, l=cfg.l_code, b=cfg.b_code, d=cfg.d_code, m=cfg.m_code,
                      k=cfg.k)
        win = wm.WinModel(lambda frame: (wcfg, s.tag, False, False),
                          lambda seq: (s.backoff, s.hyst, s.sbc_avg))
        lock_time = found["end"] + FOUND_AFTER_END + 6
        lock_frame = 1
        win.lock(found["pre"], lock_time, wcfg, s.tag, lock_frame, 0)

        syms = []
        pending_est = []   # (seq, estimate) taken, waiting for the next bound
        first_now = lock_time
        sym = win.issue(now=max(first_now, (win.sched - wm.ISSUE_LEAD - (n >> 4)) % (1 << 32)))
        syms.append(sym)
        windows = []
        estimates = {}
        while True:
            cur = syms[-1]
            # issue the next symbol
            nxt_now = (win.sched - wm.ISSUE_LEAD) % (1 << 32)
            if (win.sched + win.cfg.N + 4 * n) >= self.groups:
                break
            nxt = win.issue(now=nxt_now)
            syms.append(nxt)
            # bound of the current symbol: estimates taken so far are in
            bound = cur.sched + cur.w + n
            for seq, inc in pending_est:
                integ = (integ + (signed(inc, 32) >> s.cfo_shift)) & MASK32
            pending_est = []
            nco.upto(bound + BOUND_STEP)
            nco.set_from(bound + BOUND_STEP, coarse + integ)
            if pending_load:
                load_time = bound + BOUND_STEP
                pending_load = False
            self.events.append(Event("bound", bound, dict(seq=cur.seq,
                                                          inc=signed(coarse + integ, 32))))
            # stream far enough for the estimate of the current symbol
            nco.upto(cur.rgn_end + n + 8)
            stream = (nco.td_i.T, nco.td_q.T, 0)
            # reference in force at the correlation start of the region
            start_corr = cur.rgn_start + n
            ref, shifts = None, [0] * self.num_ant
            for t, r, u in refs:
                if t <= start_corr:
                    ref, shifts = r, u
            corr.take_reference(ref)
            rgn = sbcm.Region(start=cur.rgn_start, end=cur.rgn_end, sched=cur.sched,
                              ncode=cfg.n_code, lcode=cfg.l_code, bcode=cfg.b_code,
                              seq=cur.seq, tag=s.tag, first=cur.first)
            weights = self.region_shifts(self.s.sbc_weights, shifts, cur)
            est = self.region_estimate(corr, stream, rgn, weights)
            if self.s.sbc_cfo_weights != "same":
                corr_cfo.take_reference(ref)
                cfo_weights = self.region_shifts(self.s.sbc_cfo_weights, shifts, cur)
                est_cfo = self.region_estimate(corr_cfo, stream, rgn, cfo_weights)
                est.cfo_ok, est.cfo_inc = est_cfo.cfo_ok, est_cfo.cfo_inc
            estimates[cur.seq] = est
            win.estimate(cur.seq, est.isi, est.end, est.noisi, est.max)
            taken = gate or (load_time is not None
                             and ((cur.rgn_start - load_time) & MASK32) < (1 << 31))
            if taken:
                gate = True
                if est.cfo_ok:
                    pending_est.append((cur.seq, est.cfo_inc))
            self.events.append(Event("est", cur.rgn_end + n + 12,
                                     dict(seq=cur.seq, max=est.max, isi=est.isi, end=est.end,
                                          noisi=est.noisi, cfo_ok=est.cfo_ok,
                                          cfo_inc=signed(est.cfo_inc, 32), taken=taken,
                                          shifts=list(weights))))
            # window of the current symbol
            if cur.windowed:
                nco.upto(cur.wstart + n + 1)
                samples = (nco.td_i[:, cur.wstart:cur.wstart + n]
                           + 1j * nco.td_q[:, cur.wstart:cur.wstart + n])
                windows.append((cur, samples))
            # preamble check of the current symbol
            if cur.idx == 0:
                hi = cur.sched + n - 1 + self.l + n // 16
                nco.upto(hi + 4)
                res = self.check(nco.td_i, nco.td_q, cur.sched)
                self.events.append(Event("check", hi + 1, res or {}))
                if res and res["ok"]:
                    refs.append((res["end"] + 4, res["ref"], res["shifts"]))
        return dict(found=found, syms=syms, windows=windows, estimates=estimates,
                    lock_frame=lock_frame)

    def region_shifts(self, rule, acq_shifts, sym):
        if rule is None:
            return [0] * self.num_ant
        if isinstance(rule, (tuple, list)):
            return list(rule)
        if rule == "acq":
            return list(acq_shifts)
        if rule == "chest":
            if sym.seq < self.s.chest_from:
                return [0] * self.num_ant
            return list(self.s.chest_shifts)
        raise ValueError(rule)

    def region_estimate(self, corr, stream, rgn, shifts):
        if not any(shifts):
            return corr.region(stream, rgn, self.s.sbc_thresh, self.s.sbc_avg, self.s.ant_en,
                               mode=self.s.sbc_mode)
        new, sums = weighted_averaged(corr, stream, rgn, self.s.sbc_avg, self.s.ant_en, shifts,
                                      self.s.sbc_round)
        return corr.evaluate(rgn, new, sums, self.s.sbc_thresh, sbcm.clamp_avg(self.s.sbc_avg),
                             self.s.sbc_mode)


# -----------------------------------------------------------------------------
# Weighted correlator triples
# -----------------------------------------------------------------------------
def weighted_triples(corr, stream, rgn, ant_en, shifts, rounded=False):
    """Triples with every per-sample term of antenna a shifted right by u(a),
    rounded to nearest (half up) when rounded is set."""
    i_arr, q_arr, t0 = stream
    half = rgn.b // 2
    length = sbcm.time_diff(rgn.end, rgn.start)
    halves = length // half
    base = sbcm.time_diff(rgn.start, t0)
    idx = base + np.arange(halves * half)
    mask = np.array([(ant_en >> a) & 1 for a in range(corr.num_ant)], dtype=np.int64)
    u = np.array([min(v, 31) for v in shifts], dtype=np.int64)
    mask = mask * np.array([v < 32 for v in shifts], dtype=np.int64)
    xi = i_arr[idx] * mask
    xq = q_arr[idx] * mask
    yi = i_arr[idx + rgn.n] * mask
    yq = q_arr[idx + rgn.n] * mask
    half_lsb = ((1 << u) >> 1) if rounded else np.zeros_like(u)
    cr = ((xi * yi + xq * yq + half_lsb) >> u).sum(axis=1)
    ci = ((xq * yi - xi * yq + half_lsb) >> u).sum(axis=1)
    e1 = ((xi * xi + xq * xq + half_lsb) >> u).sum(axis=1)
    e2 = ((yi * yi + yq * yq + half_lsb) >> u).sum(axis=1)
    hs = [np.add.reduceat(v, np.arange(0, halves * half, half)) for v in (cr, ci, e1, e2)]
    out = []
    for j in range(halves - 1):
        raw = [int(h[j]) + int(h[j + 1]) for h in hs]
        mant, exp = sbcm.normalize(raw, sbcm.MAN_W)
        out.append(tuple(m << exp for m in mant))
    return out


def weighted_averaged(corr, stream, rgn, avg, ant_en, shifts, rounded=False):
    """Sbc.averaged with weighted triples; the history is kept across shifts."""
    avg = sbcm.clamp_avg(avg)
    new = weighted_triples(corr, stream, rgn, ant_en, shifts, rounded)
    offset0 = sbcm.time_diff(rgn.start, rgn.sched)
    length = sbcm.time_diff(rgn.end, rgn.start)
    if rgn.first or len(new) > corr.j_max:
        corr.empty()
        return new, new
    key = (rgn.ncode, rgn.lcode, rgn.bcode, avg, offset0, length)
    if key != corr.key:
        corr.empty()
        corr.key = key
    window = (corr.stored + [new])[-avg:]
    sums = [tuple(sum(col) for col in zip(*rows)) for rows in zip(*window)]
    corr.stored = (corr.stored + [new])[-sbcm.HIST_DEPTH:]
    return new, sums


# -----------------------------------------------------------------------------
# Windows through the chain model
# -----------------------------------------------------------------------------
def captured(windows):
    """Windows in the form of the top-level capture: (descriptor dict, samples)."""
    from vztop import decode_desc
    return [(decode_desc(sym.desc()), samples) for sym, samples in windows]
