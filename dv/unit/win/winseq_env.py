# =============================================================================
# winseq_env.py : testbench environment for window control and sequencer
# =============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import win_model as wm
from win_model import Cfg, sdiff

# register offsets (rtl/include/vz_regmap.vh)
RA_CTRL, RA_STATUS, RA_CFG_STATUS = 0x004, 0x008, 0x00C
RA_SHD_CFG0, RA_SHD_CFG1, RA_COMMIT = 0x010, 0x014, 0x018
RA_SBC_AVG, RA_WIN_BACKOFF, RA_WIN_HYST, RA_LOL_COUNT = 0x0A0, 0x0A4, 0x0A8, 0x0BC

# pulses recorded as events: signal, kind, values read with it
EVENTS = [
    ("seq_apply", "apply", ["seq_apply_late", "seq_tag", "seq_frame"]),
    ("seq_frame_go", "go", ["seq_frame"]),
    ("seq_lock_acq", "lock", ["seq_frame"]),
    ("seq_lock_lost", "lost", ["seq_frame"]),
    ("seq_search_start", "search", ["seq_frame"]),
    ("seq_pre_miss", "miss", ["seq_frame"]),
    ("seq_frame_skip", "skip", ["seq_frame"]),
    ("win_frame_valid", "report", ["win_frame_pre"]),
    ("win_frame_start", "fstart", ["win_frame_demod"]),
    ("win_sym_bound", "bound", ["td_time"]),
    ("reg_pend_valid", "pend", ["reg_pend_frame"]),
    ("sbc_est_valid", "est", ["sbc_est_seq"]),
]

EST_LATENCY = 24     # groups from region end to estimate
CHK_LATENCY = 8      # groups from preamble region end to check


class Channel:
    """Transmitter timeline and delay profile seen by the correlator stand-in.

    Frames follow each other from t0 with the configuration cfg_of(frame).
    The sample clock runs fast by ppm, so every true position drifts.
    """

    def __init__(self, t0, cfg_of, spread, ppm=0.0, frame0=0, quant=False):
        self.t0, self.cfg_of, self.spread, self.ppm = t0, cfg_of, spread, ppm
        self.quant = quant
        self.frame0 = frame0
        self.starts = []
        t = 0.0
        for f in range(frame0, frame0 + 400):
            c = cfg_of(f)
            self.starts.append((t, f, c))
            t += (c.K + 1) * (c.N + c.L)

    def nearest(self, sched):
        """True prefix start, symbol length and prefix of the symbol at sched."""
        scale = 1.0 + self.ppm * 1e-6
        rel = sdiff(sched, self.t0) / scale
        best = None
        for t, f, c in self.starts:
            if t > rel + 3 * (c.N + c.L) * (c.K + 1):
                break
            for j in range(c.K + 1):
                p = t + j * (c.N + c.L)
                d = abs(p - rel)
                if best is None or d < best[0]:
                    best = (d, p, c, f, j)
        _, p, c, f, j = best
        true = self.t0 + int(round(p * scale))
        return true, c, f, j

    def estimate(self, sched):
        true, c, f, j = self.nearest(sched)
        delta = sdiff(true, sched)
        end = delta + c.L
        spread = self.spread(f, j) if callable(self.spread) else self.spread
        noisi = spread >= c.L
        isi = delta + spread
        if self.quant:
            # positions on the half-subblock grid from S - 2B: the last subblock
            # inside the prefix ends it, the first one past the ISI starts it
            h = c.B // 2
            end = -2 * c.B + ((end + 2 * c.B) // h) * h
            isi = -2 * c.B - ((-(isi + 2 * c.B)) // h) * h
        # the best subblock is the last one inside the prefix
        return isi, end, noisi, end - c.B, (true, c, f, j)


class Env:

    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.num_ant = int(dut.NUM_ANT.value)
        self.log2_nmax = int(dut.LOG2_NMAX.value)
        self.channel = None
        self.regions = []
        self.estimates = {}
        self.truth = {}
        self.chk_fn = lambda frame, seq: True
        self.est_fn = None
        self.est_enable = True
        self.est_latency = EST_LATENCY
        self.events = []
        self.reports = []
        self.windows = []
        self.rgn_log = []

    # -------------------------------------------------------------------------
    # set-up
    # -------------------------------------------------------------------------
    async def start(self, cfg, backoff=8, hyst=2, avg=4, lol=3, time0=0x7FFFF000,
                    gap_mask=0x00, enable=True):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for sig in ("apb_psel", "apb_penable", "apb_pwrite", "td_load", "drv_ovf", "drv_lop",
                    "est_load", "chk_load", "found_load", "est_noisi", "chk_ok"):
            getattr(dut, sig).value = 0
        for sig in ("apb_paddr", "apb_pwdata", "td_load_time", "est_at", "est_seq", "est_tag",
                    "est_isi", "est_end", "est_max", "chk_at", "found_at", "found_pre"):
            getattr(dut, sig).value = 0
        dut.td_gap_mask.value = gap_mask
        dut.rst_n.value = 0
        dut.rx_rst_n.value = 0
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.rx_rst_n.value = 1
        await FallingEdge(dut.clk)
        dut.td_load.value = 1
        dut.td_load_time.value = time0
        await FallingEdge(dut.clk)
        dut.td_load.value = 0
        await self.write(RA_WIN_BACKOFF, backoff)
        await self.write(RA_WIN_HYST, hyst)
        await self.write(RA_SBC_AVG, avg)
        await self.write(RA_LOL_COUNT, lol)
        await self.commit(cfg, 0, now=True)
        await ClockCycles(dut.clk, 8)
        assert self.act_cfg() == cfg, "initial configuration not applied in idle"
        cocotb.start_soon(self._region_monitor())
        for name, kind, args in EVENTS:
            cocotb.start_soon(self._event_monitor(name, kind, args))
        cocotb.start_soon(self._report_monitor())
        cocotb.start_soon(self._window_monitor())
        if enable:
            await self.write(RA_CTRL, 1)

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------
    async def write(self, addr, data):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 1
        dut.apb_paddr.value = addr
        dut.apb_pwdata.value = data
        await FallingEdge(dut.clk)
        dut.apb_penable.value = 1
        while True:
            await ReadOnly()
            done = int(dut.apb_pready.value)
            err = int(dut.apb_pslverr.value)
            await FallingEdge(dut.clk)
            if done:
                break
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        return err

    async def commit(self, cfg, frame, now=False):
        """Shadow writes and the commit; returns the cycle the commit lands."""
        await self.write(RA_SHD_CFG0, cfg.n | (cfg.b << 8) | (cfg.d << 16) | (cfg.m << 24))
        await self.write(RA_SHD_CFG1, cfg.l | (cfg.k << 16))
        return await self.write(RA_COMMIT, (frame & 0xFFFF) | ((1 << 16) if now else 0))

    async def commit_at_cycle(self, cfg, frame, cycle, now=False):
        """Commit so that reg_pend_valid is first high in the given cycle."""
        await self.write(RA_SHD_CFG0, cfg.n | (cfg.b << 8) | (cfg.d << 16) | (cfg.m << 24))
        await self.write(RA_SHD_CFG1, cfg.l | (cfg.k << 16))
        dut = self.dut
        # setup at cycle-2, access at cycle-1, pending visible at cycle
        while self.cycle() < cycle - 3:
            await FallingEdge(dut.clk)
        assert self.cycle() == cycle - 3, "commit issued too late"
        await FallingEdge(dut.clk)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 1
        dut.apb_paddr.value = RA_COMMIT
        dut.apb_pwdata.value = (frame & 0xFFFF) | ((1 << 16) if now else 0)
        await FallingEdge(dut.clk)
        dut.apb_penable.value = 1
        await FallingEdge(dut.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        assert int(dut.u_regs.reg_pend_valid.value) == 1
        assert self.cycle() == cycle, f"pending visible at {self.cycle()}, wanted {cycle}"

    # -------------------------------------------------------------------------
    # time and state
    # -------------------------------------------------------------------------
    def now(self):
        return int(self.dut.td_time.value)

    def cycle(self):
        return int(self.dut.cycle.value)

    def act_cfg(self):
        return Cfg.unpack(int(self.dut.u_regs.reg_act_cfg.value))

    def act_tag(self):
        return int(self.dut.u_regs.reg_act_tag.value)

    async def wait_time(self, t, limit=2_000_000):
        dut = self.dut
        start = self.cycle()
        while True:
            d = sdiff(t, self.now())
            if d <= 0:
                return
            assert self.cycle() - start < limit, f"time base stuck at {self.now()} waiting for {t}"
            await ClockCycles(dut.clk, max(4, 4 * d - 8) if d > 4 else 1)

    async def wait_groups(self, n):
        await self.wait_time((self.now() + n) % wm.TIME_MOD)

    async def wait_cycle(self, c):
        while self.cycle() < c:
            await FallingEdge(self.dut.clk)

    # -------------------------------------------------------------------------
    # acquisition and correlator stand-ins
    # -------------------------------------------------------------------------
    async def found(self, at, pre):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.found_load.value = 1
        dut.found_at.value = at % wm.TIME_MOD
        dut.found_pre.value = pre % wm.TIME_MOD
        await FallingEdge(dut.clk)
        dut.found_load.value = 0

    async def _load(self, kind, **fields):
        dut = self.dut
        await FallingEdge(dut.clk)
        for k, v in fields.items():
            getattr(dut, f"{kind}_{k}").value = v
        getattr(dut, f"{kind}_load").value = 1
        await FallingEdge(dut.clk)
        getattr(dut, f"{kind}_load").value = 0

    async def _region_monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.mon_rgn_valid)
            await ReadOnly()
            desc = wm.desc_unpack(int(dut.win_rgn_desc.value))
            rgn = dict(start=int(dut.win_rgn_start.value), end=int(dut.win_rgn_end.value),
                       sched=int(dut.win_rgn_sched.value), first=int(dut.win_rgn_first.value),
                       desc=desc)
            self.regions.append(rgn)
            self.rgn_log.append(dict(cycle=self.cycle(), now=self.now(), start=rgn["start"],
                                     end=rgn["end"], sched=rgn["sched"], first=rgn["first"],
                                     desc=int(dut.win_rgn_desc.value)))
            cocotb.start_soon(self._respond(rgn))

    async def _event_monitor(self, name, kind, args):
        dut = self.dut
        sig = getattr(dut, name)
        while True:
            await RisingEdge(sig)
            await ReadOnly()
            self.events.append(dict(cycle=self.cycle(), now=self.now(), kind=kind,
                                    args=[int(getattr(dut, a).value) for a in args]))

    async def _report_monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.win_rpt_valid)
            await ReadOnly()
            t, sp = int(dut.win_rpt_timing.value), int(dut.win_rpt_spread.value)
            self.reports.append(dict(cycle=self.cycle(), desc=int(dut.win_rpt_desc.value),
                                     timing=t - 65536 if t >= 32768 else t,
                                     spread=sp - 65536 if sp >= 32768 else sp,
                                     demod=int(dut.win_rpt_demod.value)))

    async def _window_monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.win_sos)
            await ReadOnly()
            if int(dut.win_push.value):
                self.windows.append(dict(cycle=self.cycle(), desc=int(dut.win_desc.value),
                                         i=int(dut.win_i.value)))

    async def _respond(self, rgn):
        desc = rgn["desc"]
        seq = desc["seq"]
        if self.est_enable and self.channel is not None:
            if self.est_fn is not None:
                isi, end, noisi, mx = self.est_fn(rgn)
                truth = None
            else:
                isi, end, noisi, mx, truth = self.channel.estimate(rgn["sched"])
            self.estimates[seq] = (isi, end, noisi, mx)
            self.truth[seq] = truth
            await self._load("est", at=(rgn["end"] + self.est_latency) % wm.TIME_MOD, seq=seq,
                             tag=desc["tag"], isi=isi & 0xFFFF, end=end & 0xFFFF,
                             max=mx & 0xFFFF, noisi=int(noisi))
        if desc["sym"] == 0:
            ok = self.chk_fn(desc["frame"], seq)
            await self._load("chk", at=(rgn["end"] + CHK_LATENCY) % wm.TIME_MOD, ok=int(ok))

    # -------------------------------------------------------------------------
    # records
    # -------------------------------------------------------------------------
    def log_regions(self):
        return list(self.rgn_log)

    def log_reports(self):
        return list(self.reports)

    def log_events(self, kind=None):
        return [e for e in self.events if kind is None or e["kind"] == kind]

    # -------------------------------------------------------------------------
    # checks against the model
    # -------------------------------------------------------------------------
    def check_stream(self):
        dut = self.dut
        assert int(dut.err_bubble.value) == 0, "bubble missing outside a window"
        assert int(dut.err_hold.value) == 0, "bubble pushed inside a window"
        assert int(dut.err_content.value) == 0, "window content not consecutive groups"
        assert int(dut.err_length.value) == 0, "window length differs from N groups"
        assert int(dut.win_count.value) == len(self.windows)

    def check_against_model(self, model, lock_ev, pre, cfg, tag, frame, seq0,
                            count=None, check_windows=True):
        """Replays the estimates into the model and compares every region,
        report and window logged since the lock event."""
        regions = [r for r in self.log_regions() if r["cycle"] >= lock_ev["cycle"]]
        reports = [r for r in self.log_reports() if r["cycle"] >= lock_ev["cycle"]]
        if count is not None:
            regions = regions[:count]
        model.lock(pre, lock_ev["now"], cfg, tag, frame, seq0)
        delivered = {e["args"][0] for e in self.log_events("est") if e["cycle"] >= lock_ev["cycle"]}
        expected = []
        for n, r in enumerate(regions):
            sym = model.issue(r["now"])
            expected.append(sym)
            d = wm.desc_unpack(r["desc"])
            exp = wm.desc_unpack(sym.desc())
            assert d == exp, f"region {n} descriptor {d} != model {exp}"
            assert (r["start"], r["end"], r["sched"], r["first"]) == \
                (sym.rgn_start, sym.rgn_end, sym.sched, int(sym.first)), \
                f"region {n} seq {sym.seq}: {r} != model {sym}"
            if n >= 1 and (sym.seq - 1) in delivered:
                model.estimate(sym.seq - 1, *self.estimates[sym.seq - 1])
        # reports of every estimate before the last region
        by_seq = {wm.desc_unpack(r["desc"])["seq"]: r for r in reports}
        for rep in model.reports:
            got = by_seq.get(rep.seq)
            assert got is not None, f"no report for seq {rep.seq}"
            assert (got["desc"], got["timing"], got["spread"], got["demod"]) == \
                (rep.desc, rep.timing, rep.spread, int(rep.demod)), \
                f"report seq {rep.seq}: {got} != model {rep}"
        if check_windows:
            self.check_windows(expected)
        self.check_bounds(expected, lock_ev["cycle"])
        return expected

    def check_bounds(self, expected, since):
        """One symbol bound per issued symbol, at the end of its window
        position (the first released group at or after it)."""
        got = [e["now"] for e in self.log_events("bound") if e["cycle"] >= since]
        want = [(x.wstart + x.cfg.N) % wm.TIME_MOD for x in expected]
        want = [t for t in want if sdiff(self.now(), t) > 8]
        assert len(got) >= len(want), f"{len(got)} symbol bounds for {len(want)} symbols"
        for g, w in zip(got, want):
            assert 0 <= sdiff(g, w) <= 4, f"symbol bound at {g}, window end {w}"

    def check_windows(self, expected):
        """Every demodulated or tracking-only symbol has exactly one window, in
        order, starting at the model's window start with the model's
        descriptor."""
        demod = [x for x in expected if x.windowed]
        wins = [w for w in self.windows if wm.desc_unpack(w["desc"])["seq"] in
                {x.seq for x in expected}]
        by_seq = {wm.desc_unpack(w["desc"])["seq"]: w for w in wins}
        assert len(by_seq) == len(wins), "symbol windowed twice"
        for x in demod:
            w = by_seq.get(x.seq)
            if w is None:
                assert x is demod[-1], f"symbol {x.seq} never windowed"
                continue
            assert w["desc"] == x.desc(), f"window {x.seq} descriptor"
            assert w["i"] == x.wstart & 0xFFFF, \
                f"window {x.seq} starts at {w['i']:#x}, model {x.wstart & 0xFFFF:#x}"
        assert not set(by_seq) - {x.seq for x in demod}, "window for a symbol not windowed"
        return len(by_seq)
