# =============================================================================
# input_model.py : cycle model of the input stage from its specification
# =============================================================================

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
DC_SEARCH_GEAR = 6    # shift in place of k while not locked, at most k
PWR_LATENCY = 9       # release cycle of the last group + 9 + NUM_ANT


def s32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


def sat16(value):
    return max(-32768, min(32767, value))


class Stim:
    """Per-cycle input rows, packed as the harness expects."""

    FIELDS = ("rst_n", "search_start", "lock", "bound", "found", "est_valid",
              "est_ok", "ant_en", "dc_shift", "pwr_len", "cfo_shift", "lop_level",
              "acq_inc", "est_inc", "ncode", "est_start")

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
                handle.write(f"{word:072x}\n")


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
                               ant_en=s["ant_en"]))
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
    for grp in groups:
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
        cut = rst_cycles[rst_cycles > c]
        limit = cut[0] if len(cut) else n
        for a in range(num_ant):
            x_i, x_q = grp["samples"][a]
            x_i = x_i - 65536 if x_i >= 32768 else x_i
            x_q = x_q - 65536 if x_q >= 32768 else x_q
            read = min(c + DC_READ + a, n - 1)
            shift = int(stim.dc_shift[read])
            ncode = int(stim.ncode[read])
            low = search_gear(shift)
            gear = min(max(int(gears[read]), low), shift) if stim.lock[read] else low
            # a zero shift from the last read on drops its step and clears the integrator
            if zero_count[read] > zero_count[last_read[a]]:
                dc_i[a] = dc_q[a] = 0
            else:
                dc_i[a] += step_i[a]
                dc_q[a] += step_q[a]
            last_read[a] = read
            step_i[a] = step_q[a] = 0
            enabled = (grp["ant_en"] >> a) & 1
            clip = x_i in (32767, -32768) or x_q in (32767, -32768)
            if not enabled:
                y_i = y_q = 0
            elif shift == 0:
                y_i, y_q = x_i, x_q
            else:
                y_i = x_i - (dc_i[a] >> DC_FRAC)
                y_q = x_q - (dc_q[a] >> DC_FRAC)
                # a clipped sample gives no step
                if not clip:
                    step_i[a] = y_i << (DC_FRAC - gear - ncode)
                    step_q[a] = y_q << (DC_FRAC - gear - ncode)
            if clip and c + CLIP_LATENCY + a < limit:
                exp["clip"][c + CLIP_LATENCY + a] |= 1 << a
            y_i, y_q = sat16(y_i), sat16(y_q)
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

    if rot_x:
        ox, oy, _ = cordic_model.cordic(rot_x, rot_y, rot_a, np.ones(len(rot_x), bool), 18, 16, 16)
        for (t, a, time), xv, yv in zip(rot_at, ox, oy):
            exp["td_valid"][t] = 1
            exp["i"][t] = sat16((int(xv) * GAIN_COMP + (1 << 16)) >> 17) & 0xFFFF
            exp["q"][t] = sat16((int(yv) * GAIN_COMP + (1 << 16)) >> 17) & 0xFFFF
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
    return exp, groups
