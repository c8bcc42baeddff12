# =============================================================================
# win_model.py : symbol schedule model of window control
# =============================================================================
"""Transaction model of the window-control schedule and sequencer rules.

Written from the window-control and sequencer sections of the specification.
Times are time-base values (sample groups), offsets are signed samples.
"""

from dataclasses import dataclass, field

import numpy as np

from vzmodel.layout import DESC_FIELDS as LAYOUT, HDL

# Widths and descriptor layout
SEQ_W, FRAME_W, SYMIDX_W, TAG_W = (HDL[name] for name in ("SEQ_W", "FRAME_W", "SYMIDX_W",
                                                           "TAG_W"))
NCODE_W, LCODE_W, BCODE_W, DCODE_W, MCODE_W, KDATA_W = (
    HDL[name] for name in ("NCODE_W", "LCODE_W", "BCODE_W", "DCODE_W", "MCODE_W", "KDATA_W"))
CFG_W = NCODE_W + LCODE_W + BCODE_W + DCODE_W + MCODE_W + KDATA_W
MOVE_W, FLAG_W, BEXP_W = HDL["DESC_MOVE_W"], HDL["DESC_FLAG_W"], HDL["DESC_BEXP_W"]
DESC_FIELDS = [("seq", "seq"), ("frame", "frame"), ("sym", "sym"), ("tag", "tag"),
               ("n", "n_code"), ("l", "l_code"), ("b", "b_code"), ("d", "d_code"),
               ("m", "m_code"), ("k", "k"), ("move", "move"), ("flags", "flags"),
               ("bexp", "bexp")]
DESC_FIELDS = [(name, LAYOUT[field_name]) for name, field_name in DESC_FIELDS]
FLAG_NOISI, FLAG_FFT_SAT, FLAG_ABORT, FLAG_LATE, FLAG_CFG_NEW, FLAG_LOCK_FIRST, FLAG_TRAIN = (
    HDL[name] for name in ("FLAG_NOISI", "FLAG_FFT_SAT", "FLAG_ABORT", "FLAG_LATE",
                           "FLAG_CFG_NEW", "FLAG_LOCK_FIRST", "FLAG_TRAIN"))
FLAG_LSB = LAYOUT["flags"][0]

ISSUE_LEAD = 72
APP_LEAD = 80
FIRST_MARGIN = 8
TRAIN_MARGIN = 4
STEP_MAX = 256
WIN_GAP = 7
PRE_PART_MIN = -128
ACQ_ERR_SHIFT = 4
TIME_MOD = 1 << 32


def step_bound(c):
    """Largest lock step taken from a first estimate, N/32 + 8 + L + 2B."""
    return c.N // 32 + 8 + c.L + 2 * c.B


def grid_of(c):
    """L mod B/2, the distance of the last position end at or before L."""
    return c.L % (c.B // 2)


def sdiff(a, b, width=32):
    """a - b as a signed number modulo 2**width."""
    d = (a - b) % (1 << width)
    return d - (1 << width) if d >> (width - 1) else d


@dataclass(frozen=True)
class Cfg:
    n: int = 0       # code, N = 256 << n
    l: int = 8       # code, L = 8 l
    b: int = 1       # code, B = 8 << b
    d: int = 1
    m: int = 1
    k: int = 4

    @property
    def N(self):
        return 256 << self.n

    @property
    def L(self):
        return 8 * self.l

    @property
    def B(self):
        return 8 << self.b

    @property
    def K(self):
        return self.k

    def pack(self):
        v, pos = 0, 0
        for val, w in ((self.n, NCODE_W), (self.l, LCODE_W), (self.b, BCODE_W),
                       (self.d, DCODE_W), (self.m, MCODE_W), (self.k, KDATA_W)):
            v |= (val & ((1 << w) - 1)) << pos
            pos += w
        return v

    @staticmethod
    def unpack(v):
        vals = []
        for w in (NCODE_W, LCODE_W, BCODE_W, DCODE_W, MCODE_W, KDATA_W):
            vals.append(v & ((1 << w) - 1))
            v >>= w
        return Cfg(*vals)

    def legal(self, log2_nmax):
        return (self.n <= log2_nmax - 8 and self.b <= 2 and self.d <= 2 and self.m <= 4
                and self.B <= self.L <= self.N // 4 and 1 <= self.k <= 255)


def desc_pack(f):
    v = 0
    for name, (lsb, w) in DESC_FIELDS:
        v |= (f.get(name, 0) & ((1 << w) - 1)) << lsb
    return v


def desc_unpack(v):
    f = {}
    for name, (lsb, w) in DESC_FIELDS:
        f[name] = (v >> lsb) & ((1 << w) - 1)
    m = f["move"]
    f["move_s"] = m - (1 << MOVE_W) if m >> (MOVE_W - 1) else m
    return f


def sat(v, width):
    lo, hi = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return max(lo, min(hi, v))


@dataclass
class Sym:
    seq: int
    frame: int
    idx: int
    tag: int
    cfg: Cfg
    sched: int
    rgn_start: int
    rgn_end: int
    first: bool
    w: int
    wstart: int
    move: int
    flags: int
    demod: bool
    train: bool = False

    @property
    def windowed(self):
        return self.demod or self.train

    def desc(self):
        c = self.cfg
        return desc_pack(dict(seq=self.seq, frame=self.frame, sym=self.idx, tag=self.tag,
                              n=c.n, l=c.l, b=c.b, d=c.d, m=c.m, k=c.k,
                              move=self.move & ((1 << MOVE_W) - 1), flags=self.flags))


@dataclass
class Report:
    seq: int
    desc: int
    timing: int
    spread: int
    demod: bool


@dataclass
class Decision:
    mv: int
    spread: int
    noisi: bool
    epoch: int
    err: int


class WinModel:
    """Issues symbols one by one and takes estimates in sequence order.

    frame_info(frame) -> (cfg, tag, new, late) gives the configuration of a
    frame entered through a frame start. regs(seq) -> (backoff, hyst, avg)
    gives the register values sampled for a symbol.
    """

    def __init__(self, frame_info, regs):
        self.frame_info = frame_info
        self.regs = regs
        self.seq = 0
        self.syms = {}
        self.frame_starts = []       # (frame, demod, pre time) per frame start
        self.reports = []

    # -------------------------------------------------------------------------
    # lock
    # -------------------------------------------------------------------------
    def lock(self, pre_time, now, cfg, tag, frame, seq):
        self.now = now
        self.sched = pre_time
        self.idx = 0
        self.cfg, self.tag, self.fnum = cfg, tag, frame
        self.fnew = self.flate = False
        self.fdemod = False
        self.fchg = False
        self.scan = True
        self.need_first = True
        self.set_aside = False      # a first estimate beyond the bound was set aside
        self.lock_first = True
        self.step = None            # (value, min seq, spread, no-ISI)
        self.report_frame = False
        self.step_done = False
        self.step_complete = False
        self.last_window = None     # (start, N) of the last window of the lock
        self.margin = True
        self.slots = {}
        self.spread, self.noisi, self.err = 0, False, 0
        self.w_prev = 0
        self.epoch_seq, self.epoch_m = 0, 1
        self.wsum = self.dsum = 0
        self.mv_last = 0
        self.mv_hist = {}
        self.seq = seq
        self.frame_starts.append((frame, False, pre_time))

    def _advance(self):
        c = self.cfg
        self.sched = (self.sched + c.N + c.L) % TIME_MOD
        if self.idx == c.K:
            self.idx = 0
            self.fnum = (self.fnum + 1) % (1 << FRAME_W)
            ncfg, self.tag, self.fnew, self.flate = self.frame_info(self.fnum)
            self.fchg = (ncfg.n, ncfg.l, ncfg.b) != (c.n, c.l, c.b)
            self.cfg = ncfg
            self.fdemod = False
            # a frame entered while scanning loses its preamble and is
            # reported at once, otherwise at its preamble's issue
            self.report_frame = not self.scan
            if self.scan:
                self.frame_starts.append((self.fnum, False, self.sched))
        else:
            self.idx += 1

    # -------------------------------------------------------------------------
    # issue of the next tracked symbol
    # -------------------------------------------------------------------------
    def issue(self, now=None):
        while True:
            c = self.cfg
            widen = c.N >> ACQ_ERR_SHIFT
            late = c.N - widen - 2 * c.B - FIRST_MARGIN
            if self.scan and (self.idx == 0 or sdiff(self.now, self.sched + late) > 0):
                self._advance()
                continue
            break
        c = self.cfg
        q = self.seq
        widen = c.N >> ACQ_ERR_SHIFT
        smove_acc = 0
        step_hit = False
        if self.step and sdiff(q, self.step[1], 16) >= 0:
            # At most STEP_MAX per symbol, so that the move field stays exact.
            # A part whose moved issue time has passed when the estimate
            # arrives goes to the next symbol. The model does not know the
            # arrival time, so the tests keep the estimates early enough.
            value = self.step[0]
            part = max(-STEP_MAX, min(STEP_MAX, value))
            if self.idx == 0 and part < PRE_PART_MIN:
                # not taken at the preamble report, and its issue time has
                # passed by then, so the next symbol takes the part
                self.step = (value, (q + 1) % (1 << SEQ_W), self.step[2], self.step[3])
            else:
                smove_acc = part
                self.sched = (self.sched + smove_acc) % TIME_MOD
                spread_step, noisi_step = self.step[2], self.step[3]
                self.step = None
                if smove_acc != value:
                    self.step = (value - smove_acc, (q + 1) % (1 << SEQ_W), spread_step,
                                 noisi_step)
                step_hit = True
        backoff, _, avg = self.regs(q)
        m_eff = min(max(avg, 1), 16)
        cfg_epoch = self.idx == 0 and self.fchg
        epoch = step_hit or cfg_epoch or self.lock_first
        slot = self.slots.pop(q, None)
        smv = slot.mv if (slot and not epoch) else 0
        # B/2 of extra backoff until the first tracking decision
        if slot:
            self.margin = False
        margin = self.margin
        if slot:
            # the held prefix end takes a later end at once and an earlier
            # one sample by sample
            self.noisi, self.spread = slot.noisi, slot.spread
            self.err = max(slot.err, self.err - 1)
        if step_hit:
            # the step moves the schedule by the whole prefix-end error
            self.spread, self.noisi, self.step_done = spread_step, noisi_step, True
            self.err = 0
            self.step_complete = self.step is None
        if self.idx == 0:
            # a frame is demodulated from the preamble that completes the step
            self.fdemod = self.step_complete
            if self.report_frame:
                self.frame_starts.append((self.fnum, self.fdemod, self.sched))
                self.report_frame = False
        first = self.need_first and self.idx != 0
        if first:
            self.need_first = False
        # M is taken with the region strobe, after the move of q is applied
        if epoch or m_eff != self.epoch_m:
            self.epoch_seq, self.epoch_m = q, m_eff
            self.slots.pop(q + 1, None)
        self.sched = (self.sched + smv) % TIME_MOD
        # without an ISI-free region the schedule is not moved, so the window
        # is placed from the held prefix end
        end = c.L + self.err if self.noisi else c.L
        # with an ISI-free region the window stays at or before the last
        # position end at or before L
        top = c.L if self.noisi else c.L - grid_of(c)
        lb = end - backoff
        # B/2 from a measured ISI end, or the middle of a shorter ISI-free run,
        # or the centre of a subblock ending at the measured prefix end
        guard = (end - c.B // 2 if self.noisi else
                 min(self.spread + c.B // 2, (self.spread + c.L) >> 1))
        t1 = lb if lb >= guard else guard
        wt = 0 if t1 < 0 else min(t1, top)
        if margin:
            # no later than L - B until the first decision, unless the guard is
            wt = min(wt, max(c.L - c.B, guard))
        jump = step_hit or cfg_epoch or self.lock_first
        if jump or wt == self.w_prev:
            w = wt
        elif wt < self.w_prev and smv == -1:
            # never back together with the schedule (FFT window spacing)
            w = self.w_prev
        else:
            w = self.w_prev + (1 if wt > self.w_prev else -1)
        # data symbols of a frame that is not demodulated are windowed for
        # the channel estimator when their window start is still ahead
        wstart = (self.sched + w) % TIME_MOD
        train = (not self.fdemod and self.idx != 0 and now is not None
                 and sdiff(wstart, now) >= TRAIN_MARGIN
                 and (first or self.step_complete
                      or (widen + 2 * c.B < c.L and not self.step_done)))
        # a jump or a step part keeps N + WIN_GAP from the last window, by a
        # later offset or else without a window
        if (self.fdemod or train) and jump and self.last_window is not None:
            short = self.last_window[1] + WIN_GAP - sdiff(wstart, self.last_window[0])
            if short > 0 and w + short <= c.L:
                w += short
                wstart = (self.sched + w) % TIME_MOD
            elif short > 0:
                train = False
                if self.idx == 0:
                    self.fdemod = False
        if self.fdemod or train:
            self.last_window = (wstart, c.N)
        ext = widen if first else 0
        raw_move = smove_acc + smv + w - self.w_prev
        move = 0 if self.lock_first else sat(raw_move, MOVE_W)
        flags = 0
        if self.noisi:
            flags |= 1 << FLAG_NOISI
        if self.idx == 0 and self.flate:
            flags |= 1 << FLAG_LATE
        if self.idx == 0 and self.fnew:
            flags |= 1 << FLAG_CFG_NEW
        if first and not self.set_aside:
            flags |= 1 << FLAG_LOCK_FIRST
        if train:
            flags |= 1 << FLAG_TRAIN
        sym = Sym(seq=q, frame=self.fnum, idx=self.idx, tag=self.tag, cfg=c,
                  sched=self.sched, rgn_start=(self.sched - 2 * c.B - ext) % TIME_MOD,
                  rgn_end=(self.sched + c.L + 2 * c.B + ext) % TIME_MOD, first=first,
                  w=w, wstart=wstart, move=move, flags=flags,
                  demod=self.fdemod, train=train)
        self.syms[q] = sym
        self.mv_hist[q] = smv
        self.w_prev = w
        self.seq = (q + 1) % (1 << SEQ_W)
        self.scan = False
        self.lock_first = False
        self._advance()
        return sym

    # -------------------------------------------------------------------------
    # estimate of an issued symbol
    # -------------------------------------------------------------------------
    def estimate(self, s, isi, end, noisi, mx):
        r = self.syms[s]
        c = r.cfg
        # the best subblock stands in for a missing run, and for the run of a
        # first region that ends at or before the best subblock's start
        stand_in = noisi or (r.first and mx >= end)
        if stand_in:
            isi, end = mx + c.B // 2, mx + c.B
        e = end - c.L
        first = r.first and not self.step_done
        spread_s = min(c.L, max(0, isi - min(e, 0)))
        # the step moves the schedule by the whole of e
        spread_step = min(c.L, max(0, isi - e))
        _, hyst, _ = self.regs(s)
        m = self.epoch_m
        u = sdiff(s, self.epoch_seq, 16)
        usable = self.step_done and u >= m - 1
        fill = u == m - 1
        desc = r.desc() | ((1 << (FLAG_LSB + FLAG_NOISI)) if noisi else 0)
        rep = Report(seq=s, desc=desc, timing=r.w, spread=c.L if noisi else spread_s,
                     demod=r.demod)
        self.reports.append(rep)
        if first and abs(e) > step_bound(c) and not self.set_aside:
            # set aside once per lock, the next data symbol is a first region
            self.set_aside = True
            self.need_first = True
        elif first:
            self.step = (e, s + 2, spread_step, stand_in)
        if usable:
            # at the fill the span holds one move, that of the epoch's first symbol
            wn = (self.mv_hist[self.epoch_seq] if fill else
                  self.wsum + self.mv_hist[s] - self.mv_hist.get(s - m, 0))
            dn = 0 if fill else self.dsum + m * self.mv_last - wn
            # the ISI-free decision measures the prefix end against the last
            # position end at or before L
            x = m * (e + (0 if stand_in else grid_of(c))) - dn
            dec = 1 if x > m * hyst else (-1 if x < -m * hyst else 0)
            if noisi:
                dec = 0
            self.slots[s + 2] = Decision(dec, spread_s, noisi, self.epoch_seq, e)
            self.wsum, self.dsum, self.mv_last = wn, dn, dec
        else:
            self.mv_last = 0
        return rep


def window_content(start, n, num_ant):
    """Expected (i, q) words of a window of n groups from time base start."""
    t = (start + np.arange(n, dtype=np.int64)) % TIME_MOD
    i = np.repeat(t & 0xFFFF, num_ant)
    slots = np.tile(np.arange(num_ant, dtype=np.int64), n)
    q = ((np.repeat(t, num_ant) & 0x3FFF) << 2) | slots
    return i, q
