# =============================================================================
# input_model.py : cycle model of the input stage from its specification
# =============================================================================

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cordic"))
import cordic_model  # noqa: E402

MASK32 = (1 << 32) - 1
GAIN_COMP = 79594
TD_LATENCY = 24       # release decision cycle to slot 0 on the bus
CLIP_LATENCY = 3      # release cycle + 3 + antenna
DC_READ = 2           # integrator read in release cycle + 2 + antenna
DC_ADD = 2            # step added at the end of read cycle + 2
DC_FRAC = 19          # fraction bits of the integrator
DC_HALF = 1 << (DC_FRAC - 1)
DC_SEARCH_GEAR = 6    # shift in place of k while not locked, at most k
PWR_LATENCY = 9       # release cycle of the last group + 9 + NUM_ANT

# -----------------------------------------------------------------------------
# Window removal
# -----------------------------------------------------------------------------
WINDOW_SHIFT = 12     # k from which lock uses the window removal
ISSUE_LEAD = 72       # window control issues a symbol this far before S
A_LIMIT = 1 << 35     # every sum written to the integrator
ROT_W = 26
ROT_STAGES = 14
ROT_GAIN = cordic_model.gain(ROT_STAGES)
GAIN_FRAC = 12
GAIN_FIRST = 32       # first index of GAIN
GAIN_NEAR = 2487      # gain below 1/16 subcarrier
DATA_LIMIT = 640      # e_d under which a data window is measured after F
UPDATE_FRAC = 15
UPDATE_LIMIT = 1 << 33
WT_MAX = (1 << 35) - 1
MU_ONE = 1 << 16
EARLY_GROUPS = 12     # plus 4 groups per antenna


def _round(value):
    return int(math.floor(value + 0.5))


GAIN = {i: _round(2 ** GAIN_FRAC * math.pi / (ROT_GAIN * math.sin(math.pi * (2 * i + 1) / 1024)))
        for i in range(GAIN_FIRST, 256)}
MANTISSA = [1 + (2 * j + 1) / 128 for j in range(64)]
WEIGHT = [_round(2 ** 22 / m ** 2) for m in MANTISSA]
RECIP = [_round(2 ** 16 / m) for m in MANTISSA]


def s32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


def sat16(value):
    return max(-32768, min(32767, value))


def saturate(value, limit):
    return max(-limit, min(limit - 1, value))


def before(a, b):
    """a lies before b on the time base modulo 2^32."""
    return ((a - b) & MASK32) >= 1 << 31


def later(a, b):
    return b if before(a, b) else a


def loop_gain(e10):
    """Q6.12 loop gain of a window for |eps| in units of 1/1024, or None."""
    if e10 >= 4096:
        return None
    frac = e10 & 1023
    whole = e10 >> 10
    i = min(frac, 1023 - frac) // 2
    if i < GAIN_FIRST:
        return GAIN_NEAR if whole == 0 and frac < 512 else None
    gain = (e10 * GAIN[i]) >> 10
    return -gain if whole & 1 else gain


def leading(value):
    """Position of the leading one and the six bits below it."""
    top = value.bit_length() - 1
    return top, (value >> (top - 6)) & 63


def weight(gain):
    """Weight 1/G^2 of a window, Q2.22."""
    top, j = leading(abs(gain))
    assert 11 <= top <= 17, gain
    return 4 * WEIGHT[j] if top == 11 else WEIGHT[j] >> (2 * (top - 12))


def gain_mu(v, total):
    """Update gain v/Wt, Q1.16."""
    top, j = leading(total)
    return min(MU_ONE, (v * RECIP[j]) >> top)


def rotate(x, y, angle):
    """The window rotator: (x, y) turned by angle (16 bits of a full turn)."""
    angle &= 0xFFFF
    if angle >= 1 << 15:
        angle -= 1 << 16
    ox, oy, _ = cordic_model.cordic([x], [y], [angle], [True], ROT_W, 16, ROT_STAGES)
    return int(ox[0]), int(oy[0])


def derotate(y_i, y_q, angles):
    """TD bus values of saturated samples rotated by their group angles."""
    angles = np.asarray(angles, dtype=np.int64)
    angles = np.where(angles >= 32768, angles - 65536, angles)
    ox, oy, _ = cordic_model.cordic(y_i, y_q, angles, np.ones(len(angles), bool), 18, 16, 16)
    ti = np.clip((np.asarray(ox, dtype=np.int64) * GAIN_COMP + (1 << 16)) >> 17, -32768, 32767)
    tq = np.clip((np.asarray(oy, dtype=np.int64) * GAIN_COMP + (1 << 16)) >> 17, -32768, 32767)
    return ti, tq


class Stim:
    """Per-cycle input rows, packed as the harness expects."""

    FIELDS = ("rst_n", "search_start", "lock", "bound", "found", "est_valid",
              "est_ok", "ant_en", "dc_shift", "pwr_len", "cfo_shift", "lop_level",
              "acq_inc", "est_inc", "ncode", "est_start",
              "dcw_valid", "dcw_pre", "dcw_ncode", "dcw_sched", "dcw_start")

    def __init__(self, cycles, num_ant):
        self.n = cycles
        self.num_ant = num_ant
        self.valid = np.zeros((cycles, 4), dtype=bool)
        self.i = np.zeros((cycles, 4), dtype=np.int64)
        self.q = np.zeros((cycles, 4), dtype=np.int64)
        for name in self.FIELDS:
            setattr(self, name, np.zeros(cycles, dtype=np.int64))
        self.rst_n[:] = 1
        self.rst_n[:4] = 0

    def event(self, cycle, sched, start, ncode, pre):
        """One DC window event of window control."""
        self.dcw_valid[cycle] = 1
        self.dcw_sched[cycle] = sched & MASK32
        self.dcw_start[cycle] = start & MASK32
        self.dcw_ncode[cycle] = ncode
        self.dcw_pre[cycle] = int(pre)

    def write(self, path):
        with open(path, "w") as handle:
            for k in range(self.n):
                word = int(self.rst_n[k]) & 1
                for a in range(4):
                    word |= int(self.valid[k, a]) << (1 + a)
                word |= int(self.search_start[k]) << 5
                word |= int(self.lock[k]) << 6
                word |= int(self.bound[k]) << 7
                word |= int(self.found[k]) << 8
                word |= int(self.est_valid[k]) << 9
                word |= int(self.est_ok[k]) << 10
                word |= (int(self.ant_en[k]) & 0xF) << 11
                word |= (int(self.dc_shift[k]) & 0xF) << 15
                word |= (int(self.pwr_len[k]) & 0xF) << 19
                word |= (int(self.cfo_shift[k]) & 0xF) << 23
                word |= (int(self.lop_level[k]) & 0xFFFF) << 27
                word |= (int(self.acq_inc[k]) & MASK32) << 43
                word |= (int(self.est_inc[k]) & MASK32) << 75
                for a in range(4):
                    word |= (int(self.i[k, a]) & 0xFFFF) << (107 + 16 * a)
                    word |= (int(self.q[k, a]) & 0xFFFF) << (171 + 16 * a)
                word |= (int(self.ncode[k]) & 0x7) << 235
                word |= (int(self.est_start[k]) & MASK32) << 256
                word |= (int(self.dcw_valid[k]) & 1) << 288
                word |= (int(self.dcw_pre[k]) & 1) << 289
                word |= (int(self.dcw_ncode[k]) & 0x7) << 290
                word |= (int(self.dcw_sched[k]) & MASK32) << 320
                word |= (int(self.dcw_start[k]) & MASK32) << 352
                handle.write(f"{word:096x}\n")


def read_capture(path, num_ant):
    rows = []
    with open(path) as handle:
        for line in handle:
            f = line.split()
            pwr = int(f[10], 16)
            rows.append(dict(
                td_valid=int(f[0], 16), slot=int(f[1], 16),
                i=int(f[2], 16), q=int(f[3], 16), time=int(f[4], 16),
                inc=int(f[5], 16), ovf=int(f[6], 16), clip=int(f[7], 16),
                lop=int(f[8], 16), pwr_valid=int(f[9], 16),
                pwr=[(pwr >> (32 * a)) & MASK32 for a in range(num_ant)],
                ant_en=int(f[11], 16), dc_hold=int(f[12], 16)))
    return rows


def search_gear(shift):
    """Gear out of lock, and the lowest of the schedule, for reg_dc_shift shift."""
    return min(shift, DC_SEARCH_GEAR)


def schedule_groups(shift, ncode):
    """Released groups from lock until the schedule reaches the gear k."""
    return ((1 << shift) - (1 << search_gear(shift))) << ncode


def next_gear(gear, dwell, shift, ncode, lock, slot0):
    """Schedule gear and dwell count at the end of a cycle."""
    low = search_gear(shift)
    if not lock:
        return low, (1 << (low + ncode)) - 1
    if gear < low or gear > shift:
        gear = min(max(gear, low), shift)
        return gear, (1 << (gear + ncode)) - 1
    if slot0 and gear < shift:
        if dwell == 0:
            return gear + 1, (1 << (gear + 1 + ncode)) - 1
        return gear, dwell - 1
    return gear, dwell


def dc_hold_groups(ncode):
    """Released groups of the DC hold after an event, 2N."""
    return 2 * (256 << ncode)


def dc_lock_loss_hold(ncode):
    """Hold count left by a loss of lock at most, 3N/2 - 8."""
    return 3 * (256 << ncode) // 2 - 8


# -----------------------------------------------------------------------------
# Window removal state
# -----------------------------------------------------------------------------
class Window:
    """One DC window event and what the stage makes of it."""

    def __init__(self, number, cycle, sched, start, ncode, pre):
        self.number = number
        self.cycle = cycle
        self.sched = sched
        self.start = start
        self.ncode = ncode
        self.pre = bool(pre)
        self.length = 256 << ncode
        self.c1 = (start + (self.length // 4 if pre else self.length // 2)) & MASK32
        self.c2 = (start + 3 * self.length // 4) & MASK32
        self.last = (start + self.length - 1) & MASK32
        self.seen = False           # C1 released in window mode
        self.measured = False
        self.gain = None
        self.psi = []
        self.d = None
        self.ant_en = 0
        self.weight = None
        self.total = None
        self.mu = None
        self.update = None          # per antenna (I, Q), 15 fraction bits
        self.sums = None
        self.clips = None
        self.point = None           # apply group P
        self.early = None
        self.applied = set()

    def summary(self):
        return dict(number=self.number, cycle=self.cycle, sched=self.sched, start=self.start,
                    ncode=self.ncode, pre=self.pre, measured=self.measured, gain=self.gain,
                    psi=list(self.psi), d=self.d, weight=self.weight, total=self.total,
                    mu=self.mu, update=self.update, sums=self.sums, clips=self.clips,
                    point=self.point, early=self.early, applied=sorted(self.applied))


class WindowMode:
    """State of one unbroken stretch of window mode."""

    def __init__(self, period, flag):
        self.period = period
        self.flag = flag            # F
        self.total = 0              # Wt, Q13.22
        self.ncode = 0              # n_w
        self.first = True           # no measured window yet
        self.windows = []

    def owner(self, time):
        """Window whose span holds the group time, if any."""
        for win in self.windows:
            if not before(time, win.start) and before(time, (win.start + win.length) & MASK32):
                return win
        return None

    def resolve(self, num_ant):
        """Apply points of the updates whose events have arrived."""
        for m, win in enumerate(self.windows):
            if not win.measured or win.point is not None:
                continue
            if win.update is None or m + 1 >= len(self.windows):
                return
            prev = self.windows[m - 1] if m else None
            allowed = prev is None or not prev.measured or prev.early
            if prev is not None and prev.measured and prev.early is None:
                return
            nxt = self.windows[m + 1]
            early = later(nxt.sched, (win.start + win.length + 4 * num_ant + EARLY_GROUPS) & MASK32)
            if allowed and before(early, nxt.start):
                win.point, win.early = early, True
                continue
            if m + 2 >= len(self.windows):
                return
            win.point = later(self.windows[m + 2].sched, (nxt.start + nxt.length) & MASK32)
            win.early = False


def model(stim, num_ant):
    """Returns expected per-cycle outputs for the played stimulus."""
    n = stim.n
    allmask = (1 << num_ant) - 1
    exp = dict(
        td_valid=np.zeros(n, dtype=np.int64), slot=np.zeros(n, dtype=np.int64),
        i=np.zeros(n, dtype=np.int64), q=np.zeros(n, dtype=np.int64),
        time=np.zeros(n, dtype=np.int64), inc=np.zeros(n, dtype=np.int64),
        ovf=np.zeros(n, dtype=np.int64), clip=np.zeros(n, dtype=np.int64),
        lop=np.zeros(n, dtype=np.int64), pwr_valid=np.zeros(n, dtype=np.int64),
        pwr=np.zeros((n, num_ant), dtype=np.int64), ant_en=np.zeros(n, dtype=np.int64),
        dc_hold=np.zeros(n, dtype=np.int64))
    groups = []  # (release cycle, samples, angle, first, last, length)
    gears = np.zeros(n, dtype=np.int64)  # schedule gear register in each cycle

    state = None
    for k in range(n):
        if not stim.rst_n[k] or state is None:
            # registers during cycle k are their reset values
            state = dict(slot=0, en_init=1, ant_en=0, fifo=[[] for _ in range(num_ant)],
                         inc=0, coarse=0, integ=0, est=0, est_valid=0, gate=0,
                         load_pending=0, load_time=None,
                         phase=0, time=0, win_cnt=0, win_len=0, rst_cycle=k, hold=0,
                         gear=0, dwell=0, reads=[], lock_q=0)
            if not stim.rst_n[k]:
                state["in_reset"] = True
                exp["slot"][k] = 1
                exp["dc_hold"][k] = 1
                continue
        s = state
        if s.get("in_reset"):
            s["in_reset"] = False
        exp["inc"][k] = s["inc"]
        exp["ant_en"][k] = s["ant_en"]
        exp["slot"][k] = (s["slot"] + 1) % 4

        en_load = s["en_init"] or stim.search_start[k]
        en_now = int(stim.ant_en[k]) & allmask if en_load else s["ant_en"]
        ready = all((not (s["ant_en"] >> a) & 1) or len(s["fifo"][a]) > 0 for a in range(num_ant))
        release = s["slot"] == 3 and not en_load and s["ant_en"] != 0 and ready

        ovf = 0
        new_fifo = []
        head = []
        for a in range(num_ant):
            fifo = list(s["fifo"][a])
            head.append(fifo[0] if fifo else (0, 0))
            arrive = stim.valid[k, a] and (en_now >> a) & 1
            full = len(fifo) == 4 and not en_load
            if en_load:
                fifo = []
            elif release and (s["ant_en"] >> a) & 1:
                fifo.pop(0)
            if arrive and not full:
                fifo.append((int(stim.i[k, a]), int(stim.q[k, a])))
            if arrive and full:
                ovf |= 1 << a
            new_fifo.append(fifo)
        if k + 1 < n:
            exp["ovf"][k + 1] = ovf

        if release:
            samples = [head[a] if (s["ant_en"] >> a) & 1 else (0, 0) for a in range(num_ant)]
            first = s["win_cnt"] == 0
            length = int(stim.pwr_len[k]) if first else s["win_len"]
            last = s["win_cnt"] == (1 << length) - 1
            angle = (s["phase"] >> 16) & 0xFFFF
            groups.append(dict(cycle=k, samples=samples, angle=angle, first=first,
                               last=last, length=length, time=s["time"],
                               ant_en=s["ant_en"], phase=int(s["phase"]), inc=int(s["inc"])))
            s["time"] = (s["time"] + 1) & MASK32
            s["phase"] = (s["phase"] - s["inc"]) & MASK32
            if first:
                s["win_len"] = int(stim.pwr_len[k])
            s["win_cnt"] = 0 if last else s["win_cnt"] + 1

        # NCO control. An estimate is taken while the gate is on, or when its
        # region starts at or after the load time E of the lock's increment.
        bound = stim.bound[k] and stim.lock[k]
        strobe = bool(stim.est_valid[k])
        after_load = (s["load_time"] is not None
                      and ((int(stim.est_start[k]) - s["load_time"]) & MASK32) < 1 << 31)
        taken = strobe and (s["gate"] or after_load)
        nxt_est_valid = int(taken and stim.est_ok[k] and stim.lock[k])
        nxt_est = s32(stim.est_inc[k]) >> int(stim.cfo_shift[k])
        coarse, integ, gate, inc = s["coarse"], s["integ"], s["gate"], s["inc"]
        pending, load_time = s["load_pending"], s["load_time"]
        if stim.found[k]:
            coarse = (int(stim.acq_inc[k]) + s["inc"]) & MASK32
            integ = 0
        elif s["est_valid"]:
            integ = (s["integ"] + s["est"]) & MASK32
        if stim.found[k]:
            gate, pending, load_time = 0, 1, None
        elif stim.search_start[k]:
            gate, pending, load_time = 0, 0, None
        else:
            if taken:
                gate = 1
            if bound and pending:
                # the group released in the boundary's own cycle still steps
                # with the previous increment
                load_time = s["time"]
                pending = 0
        if bound:
            inc = (s["coarse"] + s["integ"]) & MASK32
        s.update(coarse=coarse, integ=integ, gate=gate, inc=inc, load_pending=pending,
                 load_time=load_time, est_valid=nxt_est_valid, est=nxt_est & MASK32)

        # gear schedule, stepped at the read cycle of slot 0 of every group
        gears[k] = s["gear"]
        slot0 = k in s["reads"]
        s["reads"] = [r for r in s["reads"] if r > k] + ([k + DC_READ] if release else [])
        s["gear"], s["dwell"] = next_gear(s["gear"], s["dwell"], int(stim.dc_shift[k]),
                                          int(stim.ncode[k]), stim.lock[k], slot0)

        # DC hold count: cleared by a new shift or N code and by new enables at a
        # search start, cut to N/2 + 8 groups short of the end when lock falls,
        # else one per released group
        limit = dc_hold_groups(int(stim.ncode[k]))
        exp["dc_hold"][k] = int(s["hold"] < limit)
        changed = k > 0 and (stim.dc_shift[k] != stim.dc_shift[k - 1]
                             or stim.ncode[k] != stim.ncode[k - 1])
        new_enables = stim.search_start[k] and (int(stim.ant_en[k]) & allmask) != s["ant_en"]
        if changed or new_enables:
            s["hold"] = 0
        elif s["lock_q"] and not stim.lock[k]:
            s["hold"] = min(s["hold"], dc_lock_loss_hold(int(stim.ncode[k])))
        elif release and s["hold"] < limit:
            s["hold"] += 1
        s["lock_q"] = int(stim.lock[k])

        if en_load:
            s["ant_en"] = int(stim.ant_en[k]) & allmask
        s["en_init"] = 0
        s["fifo"] = new_fifo
        s["slot"] = (s["slot"] + 1) % 4

    # Window mode per cycle. A stretch of it is one period, numbered by the
    # cycles out of window mode before it, and every cycle out of it clears
    # the window state.
    mode = (stim.lock != 0) & (stim.dc_shift >= WINDOW_SHIFT) & (stim.rst_n != 0)
    breaks = np.cumsum(~mode)
    events = [k for k in np.flatnonzero(stim.dcw_valid) if mode[k]]
    next_event = 0
    windows_all = []
    modes = None

    def flag_at(start):
        return (start == 0 or not stim.lock[start - 1] or stim.dc_shift[start - 1] == 0
                or not stim.rst_n[start - 1])

    # datapath per group, in release order; a reset clears the per-antenna state
    dc_i = [0] * num_ant
    dc_q = [0] * num_ant
    # step of each antenna's last read, added at the end of its read cycle + 2
    step_i = [0] * num_ant
    step_q = [0] * num_ant
    last_read = [0] * num_ant
    # cycles with the shift at 0 clear every integrator
    zero_count = np.concatenate([[0], np.cumsum(stim.dc_shift == 0)])
    acc = [0] * num_ant
    pwr_next = [0] * num_ant
    pwr_out = [0] * num_ant
    lop_state = 0
    last_reset = -1
    rot_x, rot_y, rot_a, rot_at = [], [], [], []
    rst_cycles = np.flatnonzero(stim.rst_n == 0)
    by_time = {}
    estimate = np.zeros((len(groups), num_ant, 2), dtype=np.int64)
    clipped = np.zeros((len(groups), num_ant), dtype=bool)
    y_sat = np.zeros((len(groups), num_ant, 2), dtype=np.int64)

    def integrator(a, cycle):
        """Integrator of antenna a during the cycle."""
        if last_read[a] + DC_ADD < cycle:
            return (saturate(dc_i[a] + step_i[a], A_LIMIT), saturate(dc_q[a] + step_q[a], A_LIMIT))
        return dc_i[a], dc_q[a]

    for index, grp in enumerate(groups):
        c = grp["cycle"]
        prior = rst_cycles[rst_cycles < c]
        if len(prior) and prior[-1] != last_reset:
            last_reset = prior[-1]
            dc_i = [0] * num_ant
            dc_q = [0] * num_ant
            step_i = [0] * num_ant
            step_q = [0] * num_ant
            acc = [0] * num_ant
            pwr_next = [0] * num_ant
            pwr_out = [0] * num_ant
            lop_state = 0
            by_time = {}
        by_time[grp["time"]] = index
        cut = rst_cycles[rst_cycles > c]
        limit = cut[0] if len(cut) else n

        # window mode at the release: events up to this cycle, then captures
        if not mode[c]:
            modes = None
        elif modes is None or modes.period != breaks[c]:
            start = int(np.flatnonzero(~mode[:c + 1])[-1]) + 1 if breaks[c] else 0
            modes = WindowMode(int(breaks[c]), flag_at(start))
        while next_event < len(events) and events[next_event] <= c:
            e = events[next_event]
            next_event += 1
            if modes is not None and breaks[e] == modes.period:
                win = Window(len(modes.windows), int(e), int(stim.dcw_sched[e]),
                             int(stim.dcw_start[e]), int(stim.dcw_ncode[e]),
                             int(stim.dcw_pre[e]))
                modes.windows.append(win)
                windows_all.append(win)
        if modes is not None:
            release_window(modes, grp, c, stim, num_ant, integrator)
            modes.resolve(num_ant)

        for a in range(num_ant):
            x_i, x_q = grp["samples"][a]
            x_i = x_i - 65536 if x_i >= 32768 else x_i
            x_q = x_q - 65536 if x_q >= 32768 else x_q
            read = min(c + DC_READ + a, n - 1)
            shift = int(stim.dc_shift[read])
            ncode = int(stim.ncode[read])
            locked = bool(stim.lock[read])
            low = search_gear(shift)
            gear = min(max(int(gears[read]), low), shift) if locked else low
            # a zero shift from the last read on drops its step and clears the integrator
            if zero_count[read] > zero_count[last_read[a]]:
                dc_i[a] = dc_q[a] = 0
            else:
                dc_i[a] = saturate(dc_i[a] + step_i[a], A_LIMIT)
                dc_q[a] = saturate(dc_q[a] + step_q[a], A_LIMIT)
            last_read[a] = read
            step_i[a] = step_q[a] = 0
            enabled = (grp["ant_en"] >> a) & 1
            clip = x_i in (32767, -32768) or x_q in (32767, -32768)
            clipped[index, a] = clip and enabled
            if locked:
                d_i = (dc_i[a] + DC_HALF) >> DC_FRAC
                d_q = (dc_q[a] + DC_HALF) >> DC_FRAC
            else:
                d_i = dc_i[a] >> DC_FRAC
                d_q = dc_q[a] >> DC_FRAC
            if not enabled:
                y_i = y_q = 0
            elif shift == 0:
                y_i, y_q = x_i, x_q
            else:
                y_i = x_i - d_i
                y_q = x_q - d_q
                estimate[index, a] = (d_i, d_q)
                if mode[read]:
                    # an update of window mode takes the place of the sample's step
                    if modes is not None and breaks[read] == modes.period:
                        for win in modes.windows:
                            if (win.point is not None and a not in win.applied
                                    and ((win.point - 1) & MASK32) == grp["time"]):
                                win.applied.add(a)
                                step_i[a] = win.update[a][0] << (DC_FRAC - UPDATE_FRAC)
                                step_q[a] = win.update[a][1] << (DC_FRAC - UPDATE_FRAC)
                elif not clip:
                    # a clipped sample gives no step
                    step_i[a] = y_i << (DC_FRAC - gear - ncode)
                    step_q[a] = y_q << (DC_FRAC - gear - ncode)
            if clip and c + CLIP_LATENCY + a < limit:
                exp["clip"][c + CLIP_LATENCY + a] |= 1 << a
            y_i, y_q = sat16(y_i), sat16(y_q)
            y_sat[index, a] = (y_i, y_q)
            p = y_i * y_i + y_q * y_q
            acc[a] = p if grp["first"] else acc[a] + p
            if grp["last"]:
                pwr_next[a] = acc[a] >> grp["length"]
            t = c + TD_LATENCY + a
            if t < limit:
                rot_x.append(y_i)
                rot_y.append(y_q)
                rot_a.append(grp["angle"] - 65536 if grp["angle"] >= 32768 else grp["angle"])
                rot_at.append((t, a, grp["time"]))
        if grp["last"]:
            t = c + PWR_LATENCY + num_ant
            if t < limit:
                pwr_out = list(pwr_next)
                exp["pwr_valid"][t] = 1
                en = grp["ant_en"]
                lop_level = int(stim.lop_level[min(t, n - 1)])
                below = all(pwr_out[a] < (lop_level << 8) or not (en >> a) & 1
                            for a in range(num_ant))
                cond = en != 0 and below and lop_level != 0
                if t + 1 < limit and cond and not lop_state:
                    exp["lop"][t + 1] = 1
                lop_state = cond
                rst_after = limit
                exp["pwr"][t:rst_after] = pwr_out

        # the update of a measured window once its last group is on the bus
        if modes is not None:
            win = modes.owner(grp["time"])
            if win is not None and win.measured and grp["time"] == win.last:
                form_update(modes, win, by_time, groups, y_sat, clipped, num_ant,
                            lambda a: integrator(a, n + 1))
                modes.resolve(num_ant)

    if rot_x:
        ox, oy = derotate(rot_x, rot_y, rot_a)
        for (t, a, time), xv, yv in zip(rot_at, ox, oy):
            exp["td_valid"][t] = 1
            exp["i"][t] = int(xv) & 0xFFFF
            exp["q"][t] = int(yv) & 0xFFFF
            exp["time"][t] = time
    # registers read their reset values while rst_n is low
    for name in ("td_valid", "i", "q", "time", "inc", "ovf", "clip", "lop", "pwr_valid", "ant_en"):
        exp[name][stim.rst_n == 0] = 0
    exp["pwr"][stim.rst_n == 0] = 0
    # the time base holds between groups
    current = 0
    for k in range(n):
        if not stim.rst_n[k]:
            current = 0
        if exp["td_valid"][k]:
            current = exp["time"][k]
        exp["time"][k] = current
    exp["estimate"] = estimate
    exp["windows"] = [w.summary() for w in windows_all]
    return exp, groups


def release_window(modes, grp, cycle, stim, num_ant, integrator):
    """Weight decay and the captures of one group released in window mode."""
    time = grp["time"]
    shift = int(stim.dc_shift[cycle])
    decay = shift + modes.ncode
    win = modes.owner(time)
    if win is not None and time == win.c1:
        inc = s32(grp["inc"])
        e = abs(inc) & MASK32
        e_d = e >> (14 - win.ncode)
        e_p = e >> (15 - win.ncode)
        win.seen = True
        win.psi = [(((grp["phase"] + (inc >> 1)) & MASK32) >> 16)]
        win.gain = loop_gain(e_p if win.pre else e_d)
        win.measured = (win.gain is not None
                        and (win.pre or e_d < DATA_LIMIT or modes.flag))
        win.ant_en = grp["ant_en"]
        win.d = []
        for a in range(num_ant):
            a_i, a_q = integrator(a, cycle)
            win.d.append(((a_i + DC_HALF) >> DC_FRAC, (a_q + DC_HALF) >> DC_FRAC))
    if win is not None and win.pre and time == win.c2 and win.seen:
        inc = s32(grp["inc"])
        win.psi.append(((grp["phase"] + (inc >> 1)) & MASK32) >> 16)
    if win is not None and time == win.last and win.measured:
        v = weight(win.gain)
        win.weight = v
        if modes.first:
            modes.total = v
            win.mu = MU_ONE
            modes.first = False
        else:
            modes.total = min(WT_MAX, modes.total - (modes.total >> decay) + v)
            win.mu = gain_mu(v, modes.total)
        win.total = modes.total
        modes.ncode = win.ncode
        if win.pre:
            modes.flag = False
        return
    modes.total -= modes.total >> decay


def form_update(modes, win, by_time, groups, y_sat, clipped, num_ant, integrator):
    """Update of every antenna from the window's TD bus sums."""
    first = by_time[win.start]
    span = range(first, first + win.length)
    angles = [groups[j]["angle"] for j in span]
    halves = ((0, win.length // 2), (win.length // 2, win.length)) if win.pre else \
        ((0, win.length),)
    win.sums, win.clips, win.update = [], [], []
    pending = [w for w in modes.windows if w is not win and w.update is not None
               and w.number < win.number]
    for a in range(num_ant):
        ti, tq = derotate(y_sat[first:first + win.length, a, 0],
                          y_sat[first:first + win.length, a, 1], angles)
        sums = [(int(ti[lo:hi].sum()), int(tq[lo:hi].sum())) for lo, hi in halves]
        count = int(clipped[first:first + win.length, a].sum())
        r_i = r_q = 0
        for (b_i, b_q), psi in zip(sums, win.psi):
            o_i, o_q = rotate(b_i >> win.ncode, b_q >> win.ncode, -psi)
            r_i += o_i
            r_q += o_q
        # the integrator once every earlier update is in
        a_i, a_q = integrator(a)
        for w in pending:
            if a not in w.applied:
                a_i = saturate(a_i + (w.update[a][0] << (DC_FRAC - UPDATE_FRAC)), A_LIMIT)
                a_q = saturate(a_q + (w.update[a][1] << (DC_FRAC - UPDATE_FRAC)), A_LIMIT)
        update = []
        for r, acc, d in ((r_i, a_i, win.d[a][0]), (r_q, a_q, win.d[a][1])):
            b = saturate((r * win.gain) >> 5, UPDATE_LIMIT)
            q = (acc - (d << DC_FRAC)) >> 4
            x = saturate(b - q, UPDATE_LIMIT)
            update.append((x * win.mu) >> 16)
        if not (win.ant_en >> a) & 1 or count > win.length // 8:
            update = [0, 0]
        win.sums.append(sums)
        win.clips.append(count)
        win.update.append(tuple(update))
