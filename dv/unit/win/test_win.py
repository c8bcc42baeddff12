# =============================================================================
# test_win.py : window control tests
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

import win_model as wm
from win_model import Cfg, sdiff
from winseq_env import Env, Channel

BASE = Cfg(n=0, l=4, b=1, d=1, m=1, k=4)       # N 256, L 32, B 16, K 4


def regs_const(backoff, hyst, avg):
    return lambda seq: (backoff, hyst, avg)


def frames_const(cfg, tag):
    return lambda frame: (cfg, tag, False, False)


async def lock_on(env, channel, err, frame_delay=None):
    """Reports the preamble of channel frame 0 as found with a timing error."""
    env.channel = channel
    c = channel.cfg_of(channel.frame0)
    at = channel.t0 + (frame_delay if frame_delay is not None else 3 * c.N // 2 + c.L + 12)
    await env.found(at, channel.t0 + err)
    while not env.log_events("lock"):
        await ClockCycles(env.dut.clk, 16)
    return env.log_events("lock")[-1]


async def run_frames(env, frames, cfg):
    await env.wait_groups(frames * (cfg.K + 1) * (cfg.N + cfg.L))
    await ClockCycles(env.dut.clk, 40)


def frame_checks(env, model):
    """Frame starts, skipped frames and symbol bounds against the model."""
    starts = env.log_events("fstart")
    exp = [int(d) for _, d, _ in model.frame_starts]
    got = [e["args"][0] for e in starts]
    assert got[:len(exp)] == exp[:len(got)], f"frame demodulation {got} != {exp}"
    skips = env.log_events("skip")
    assert len(skips) == sum(1 for d in got if d == 0), "skipped frames not counted"


# =============================================================================
# Tracking at a fixed configuration
# =============================================================================
@cocotb.test()
async def track_basic(dut):
    """Lock with a timing error, first-estimate step, steady tracking, window
    content with gaps in the sample stream, reports and frame starts."""
    env = Env(dut, "track_basic")
    await env.start(BASE, backoff=8, hyst=2, avg=4, gap_mask=0x07)
    t0 = env.now() + 400
    ch = Channel(t0, lambda f: BASE, spread=12)
    lock = await lock_on(env, ch, err=+21)
    await run_frames(env, 6, BASE)
    model = wm.WinModel(frames_const(BASE, env.act_tag()), regs_const(8, 2, 4))
    syms = env.check_against_model(model, lock, t0 + 21, BASE, env.act_tag(),
                                   lock["args"][0], 0)
    env.check_stream()
    frame_checks(env, model)
    first = [s for s in syms if s.first]
    assert len(first) == 1 and syms[0].first, "first region after lock"
    assert any(s.move == -21 + 0 or s.move < 0 for s in syms), "first estimate step missing"
    demod = [s for s in syms if s.demod]
    assert demod and demod[0].idx == 0, "demodulation must start at a preamble"
    # every window starts inside the ISI-free part of its prefix
    for s in demod:
        true, c, f, j = ch.nearest(s.sched)
        assert sdiff(s.wstart, true) >= 12 and sdiff(s.wstart, true) <= c.L, \
            f"window {s.seq} outside the ISI-free prefix"
    assert len(env.windows) >= len(demod) - 1


def tx_frames(plan, base):
    """Transmitted configuration per transmitter frame from {frame: cfg}."""
    def cfg_of(f):
        cur = base
        for start in sorted(plan):
            if f >= start:
                cur = plan[start]
        return cur
    return cfg_of


def rx_frames(plan, base, tag0, offset):
    """Receiver frame info for a plan of on-time commits, given the receiver
    frame number of transmitter frame 0."""
    cfg_of = tx_frames(plan, base)

    def info(frame):
        f = frame - offset
        c = cfg_of(f)
        changes = sum(1 for s in plan if s <= f)
        return c, (tag0 + changes) % 16, f in plan, False
    return info


async def commit_plan(env, plan, offset):
    """Commits each planned configuration one frame ahead of its frame."""
    for f in sorted(plan):
        target = f + offset
        while env.dut.seq_frame.value.to_unsigned() < target - 1:
            await ClockCycles(env.dut.clk, 64)
        await env.commit(plan[f], target)


async def tracked_run(env, base, plan, frames, err=+13, spread=12, ppm=0.0, backoff=8,
                      hyst=2, avg=4, regs=None, quant=False):
    t0 = env.now() + 400
    ch = Channel(t0, tx_frames(plan, base), spread=spread, ppm=ppm, quant=quant)
    tag0 = env.act_tag()
    lock = await lock_on(env, ch, err=err)
    offset = lock["args"][0]
    cocotb.start_soon(commit_plan(env, plan, offset))
    total = sum((tx_frames(plan, base)(f).K + 1) *
                (tx_frames(plan, base)(f).N + tx_frames(plan, base)(f).L) for f in range(frames))
    await env.wait_time(t0 + total)
    await ClockCycles(env.dut.clk, 40)
    model = wm.WinModel(rx_frames(plan, base, tag0, offset),
                        regs or regs_const(backoff, hyst, avg))
    syms = env.check_against_model(model, lock, t0 + err, base, tag0, offset, 0)
    env.check_stream()
    frame_checks(env, model)
    assert not env.log_events("lost"), "lock lost"
    return syms, ch, model


def assert_isi_free(ch, syms, spread):
    for s in syms:
        if not s.demod:
            continue
        true, c, f, j = ch.nearest(s.sched)
        off = sdiff(s.wstart, true)
        assert spread <= off <= c.L, f"window {s.seq} at {off} outside [{spread}, {c.L}]"


# =============================================================================
# Sampling drift: single-sample slips
# =============================================================================
@cocotb.test()
async def drift_slips(dut):
    """A sample clock 1,500 ppm fast is followed by moves of one sample, each
    carried in the move field, with the window kept in the ISI-free part."""
    env = Env(dut, "drift_slips")
    env.est_latency = BASE.N + 40        # as late as the correlator delivers
    await env.start(BASE, backoff=8, hyst=1, avg=4, gap_mask=0x03)
    syms, ch, model = await tracked_run(env, BASE, {}, 9, err=-17, ppm=1500.0, hyst=1)
    steps = [s for s in syms if abs(s.move) > 2]
    assert len(steps) == 1, f"only the lock step may exceed two samples: {steps}"
    later = syms[syms.index(steps[0]) + 1:]
    # the move field also carries the release of the first-window margin
    moves = [model.mv_hist[s.seq] for s in later]
    assert sum(1 for m in moves if m == 1) >= 5, "drift not followed"
    assert all(m in (0, 1) for m in moves)
    assert all(s.move in (0, 1, 2) for s in later)
    assert_isi_free(ch, syms, 12)


# =============================================================================
# First estimate without an ISI-free region
# =============================================================================
@cocotb.test()
async def first_noisi_step(dut):
    """A first estimate with no ISI-free position still steps, from the timing
    maximum: the prefix end is taken at the end of the best subblock, the
    windows carry FLAG_NOISI until an estimate with an ISI-free position, and
    demodulation starts at the next preamble."""
    env = Env(dut, "first_noisi_step")
    await env.start(BASE, backoff=8, hyst=2, avg=2)
    state = {"n": 0}

    def est(rgn):
        isi, end, noisi, mx, truth = env.channel.estimate(rgn["sched"])
        state["n"] += 1
        if state["n"] == 1:
            return BASE.L, BASE.L, True, mx
        return isi, end, noisi, mx
    env.est_fn = est
    syms, ch, _ = await tracked_run(env, BASE, {}, 5, err=+19, avg=2)
    firsts = [s for s in syms if s.first]
    assert len(firsts) == 1 and syms[0].first
    first_est = env.estimates[firsts[0].seq]
    steps = [s for s in syms if s.move not in (0, 1, -1)]
    assert len(steps) == 1, f"one lock step expected: {steps}"
    # the maximum is the last subblock inside the prefix, so the step puts
    # the scheduled prefix end on the true one
    assert first_est[3] == -19 + BASE.L - BASE.B
    true, _, _, _ = ch.nearest(steps[0].sched)
    assert sdiff(steps[0].sched, true) == 0, "step not taken from the maximum"
    assert steps[0].flags & (1 << wm.FLAG_NOISI), "step from the maximum not flagged"
    demod = [s for s in syms if s.demod]
    assert demod and demod[0].idx == 0, "demodulation must start at a preamble"
    assert_isi_free(ch, syms, 12)


# =============================================================================
# First estimate with a false run ahead of the prefix
# =============================================================================
@cocotb.test()
async def first_false_run(dut):
    """A first estimate whose run is a lone position 40 samples ahead of the
    scheduled prefix start, while its maximum lies on the true prefix, steps
    from the maximum: the run ends before the best subblock starts, so the
    best subblock stands in and the step windows carry FLAG_NOISI."""
    env = Env(dut, "first_false_run")
    await env.start(BASE, backoff=8, hyst=2, avg=2)
    state = {"n": 0}

    def est(rgn):
        isi, end, noisi, mx, truth = env.channel.estimate(rgn["sched"])
        state["n"] += 1
        if state["n"] == 1:
            return -40, -40 + BASE.B, False, mx
        return isi, end, noisi, mx
    env.est_fn = est
    syms, ch, _ = await tracked_run(env, BASE, {}, 5, err=+19, avg=2)
    firsts = [s for s in syms if s.first]
    assert len(firsts) == 1 and syms[0].first
    first_est = env.estimates[firsts[0].seq]
    assert first_est[3] >= first_est[1], "the maximum must lie past the false run"
    steps = [s for s in syms if s.move not in (0, 1, -1)]
    assert len(steps) == 1, f"one lock step expected: {steps}"
    true, _, _, _ = ch.nearest(steps[0].sched)
    assert sdiff(steps[0].sched, true) == 0, "step taken from the false run"
    assert steps[0].flags & (1 << wm.FLAG_NOISI), "step from the maximum not flagged"
    first_rep = next(r for r in env.log_reports()
                     if wm.desc_unpack(r["desc"])["seq"] == firsts[0].seq)
    assert not first_rep["desc"] & (1 << (wm.FLAG_LSB + wm.FLAG_NOISI)), \
        "the report keeps the estimate's own flag"
    demod = [s for s in syms if s.demod]
    assert demod and demod[0].idx == 0, "demodulation must start at a preamble"
    assert_isi_free(ch, syms, 12)


# =============================================================================
# First estimate with a genuine run and a late noise maximum
# =============================================================================
@cocotb.test()
async def first_genuine_run_late_max(dut):
    """A first estimate whose run lies on the true prefix, 40 samples ahead of
    the schedule, while its noise maximum lies 60 samples after the schedule,
    must step from the run so that the windows stay in the true prefix. This
    expectation is what the product needs, not what the model gives, because
    the model follows the stand-in rule and steps 100 samples late."""
    flat = Cfg(n=2, l=1, b=0, d=1, m=1, k=4)      # N 1,024, L 8, B 8
    env = Env(dut, "first_genuine_run_late_max")
    await env.start(flat, backoff=8, hyst=2, avg=2)
    state = {"n": 0}

    def est(rgn):
        isi, end, noisi, mx, truth = env.channel.estimate(rgn["sched"])
        state["n"] += 1
        if state["n"] == 1:
            # noise maximum in the data
            return isi, end, noisi, end - flat.L + 100
        return isi, end, noisi, mx
    env.est_fn = est
    syms, ch, _ = await tracked_run(env, flat, {}, 5, err=+40, spread=0, backoff=8, avg=2)
    firsts = [s for s in syms if s.first]
    assert len(firsts) == 1 and syms[0].first
    first_est = env.estimates[firsts[0].seq]
    assert first_est == (-40, -32, False, 60), f"first estimate {first_est}"

    # step onto the true prefix
    steps = [s for s in syms if s.move not in (0, 1, -1)]
    assert len(steps) == 1, f"one lock step expected: {steps}"
    true, _, _, _ = ch.nearest(steps[0].sched)
    late = sdiff(steps[0].sched, true)
    assert late == 0, f"step {late} samples off the true prefix end, taken from the noise maximum"
    demod = [s for s in syms if s.demod]
    assert demod and demod[0].idx == 0, "demodulation must start at a preamble"
    assert_isi_free(ch, syms, 0)


# =============================================================================
# Lock step beyond the acquisition bound
# =============================================================================
async def late_first_run(dut, name, late_estimates):
    """N 1,024, L 8, B 8 on one path, acquisition 20 samples early. The first
    late_estimates first estimates read the run 100 samples late."""
    flat = Cfg(n=2, l=1, b=0, d=1, m=1, k=4)
    env = Env(dut, name)
    env.est_latency = flat.N + 40        # as late as the correlator delivers
    await env.start(flat, backoff=8, hyst=2, avg=2)
    state = {"n": 0}

    def est(rgn):
        isi, end, noisi, mx, truth = env.channel.estimate(rgn["sched"])
        if rgn["first"]:
            state["n"] += 1
            if state["n"] <= late_estimates:
                return isi + 100, end + 100, noisi, mx + 100
        return isi, end, noisi, mx
    env.est_fn = est
    syms, ch, _ = await tracked_run(env, flat, {}, 6, err=-20, spread=0, backoff=8, avg=2)
    return flat, syms, ch


@cocotb.test()
async def step_set_aside_once(dut):
    """A first estimate 100 samples late at N 1,024, L 8, B 8 lies beyond
    N/32 + 8 + L + 2B = 64. It is set aside without a step, the next data
    symbol is correlated as a widened first region without FLAG_LOCK_FIRST,
    and its estimate steps the schedule onto the true prefix."""
    flat, syms, ch = await late_first_run(dut, "step_set_aside_once", 1)
    firsts = [s for s in syms if s.first]
    assert len(firsts) == 2, f"first regions {[(s.seq, s.frame, s.idx) for s in firsts]}"
    assert firsts[0].flags & (1 << wm.FLAG_LOCK_FIRST), "the lock's first region is marked"
    assert not firsts[1].flags & (1 << wm.FLAG_LOCK_FIRST), "the second first region is marked"
    assert firsts[1].idx != 0, "a preamble was made a first region"
    assert firsts[1].rgn_start == (firsts[1].sched - 2 * flat.B - flat.N // 16) % wm.TIME_MOD
    steps = [s for s in syms if s.move not in (0, 1, -1, 2)]
    assert len(steps) == 1 and steps[0].seq > firsts[1].seq, \
        f"steps {[(s.seq, s.move) for s in steps]} against the second first region {firsts[1].seq}"
    true, _, _, _ = ch.nearest(steps[0].sched)
    assert sdiff(steps[0].sched, true) == 0, "step not onto the true prefix"
    demod = [s for s in syms if s.demod]
    assert demod and demod[0].idx == 0 and demod[0].seq > steps[0].seq - 1
    assert_isi_free(ch, syms, 0)


@cocotb.test()
async def step_taken_after_set_aside(dut):
    """When the second first estimate also lies beyond the bound, its step is
    taken all the same, so demodulation is never withheld for good."""
    flat, syms, ch = await late_first_run(dut, "step_taken_after_set_aside", 2)
    firsts = [s for s in syms if s.first]
    assert len(firsts) == 2, f"first regions {[(s.seq, s.frame, s.idx) for s in firsts]}"
    steps = [s for s in syms if abs(s.move) > 2]
    assert len(steps) == 1 and steps[0].move in range(118, 123), \
        f"steps {[(s.seq, s.move) for s in steps]}"
    assert any(s.demod for s in syms), "no frame demodulated"


# =============================================================================
# Prefix end against the position grid
# =============================================================================
@cocotb.test()
async def grid_prefix_end(dut):
    """N 512, L 88, B 32 with positions on the B/2 grid: the last subblock end
    at or before the prefix end lies 8 samples before L or after it, never on
    it. The move decision takes it against L - 8, so the schedule keeps still
    instead of moving by one sample in every symbol, and with a backoff of 4
    the window stays at or before L - 8."""
    cfg = Cfg(n=1, l=11, b=2, d=1, m=1, k=4)
    env = Env(dut, "grid_prefix_end")
    await env.start(cfg, backoff=4, hyst=2, avg=4)
    syms, ch, model = await tracked_run(env, cfg, {}, 6, err=+5, spread=12, backoff=4,
                                        quant=True)
    steps = [s for s in syms if abs(s.move) > 2]
    later = syms[syms.index(steps[0]) + 1:] if steps else syms
    moves = [model.mv_hist[s.seq] for s in later]
    assert sum(1 for m in moves if m) <= 1, f"schedule moves {moves}"
    for s in syms:
        if s.demod and not s.flags & (1 << wm.FLAG_NOISI):
            assert s.w <= cfg.L - 8, f"window {s.seq} at offset {s.w} past L - 8"
    assert_isi_free(ch, syms, 12)


# =============================================================================
# First windows after a late first estimate
# =============================================================================
@cocotb.test()
async def first_window_margin(dut):
    """A first estimate whose prefix end is 12 samples late (more than B/2)
    steps the schedule late. The limit of L - B until the first decision keeps
    every demodulated window in the ISI-free region until tracking has pulled
    the schedule back, and the window returns to L - backoff afterwards."""
    env = Env(dut, "first_window_margin")
    await env.start(BASE, backoff=8, hyst=2, avg=4)
    state = {"n": 0}

    def est(rgn):
        isi, end, noisi, mx, truth = env.channel.estimate(rgn["sched"])
        state["n"] += 1
        if state["n"] == 1:
            return isi, end + 12, noisi, mx
        return isi, end, noisi, mx
    env.est_fn = est
    syms, ch, _ = await tracked_run(env, BASE, {}, 8, err=-20, spread=12, avg=4)
    steps = [s for s in syms if s.move not in (0, 1, -1)]
    assert len(steps) == 1, f"one lock step expected: {steps}"
    true, _, _, _ = ch.nearest(steps[0].sched)
    assert sdiff(steps[0].sched, true) == 12, "step not taken from the late estimate"
    assert steps[0].w == BASE.L - BASE.B, "no limit at the step"
    assert_isi_free(ch, syms, 12)
    last = syms[-1]
    true, _, _, _ = ch.nearest(last.sched)
    assert last.w == BASE.L - 8, f"margin not released: window offset {last.w}"
    assert abs(sdiff(last.sched, true)) <= 2, "schedule not pulled back"


# =============================================================================
# Tracking-only windows of the lock frame
# =============================================================================
@cocotb.test()
async def lock_frame_training(dut):
    """Data symbols of the lock frame whose window start is still ahead at the
    issue are windowed with FLAG_TRAIN and reported without demodulation. With
    L 64 every such symbol trains. With L 32 only the first region and the
    symbols from the one that completes the step may, because the step may
    move the next window back by up to N/16 + 2B, and the first region's
    window has passed when the preamble is found this late."""
    for cfg, label in ((Cfg(n=0, l=8, b=1, d=1, m=1, k=4), "L64"), (BASE, "L32")):
        env = Env(dut, f"lock_frame_training_{label}")
        await env.start(cfg, backoff=8, hyst=2, avg=2)
        syms, ch, _ = await tracked_run(env, cfg, {}, 4, err=+7, avg=2)
        lock_frame = syms[0].frame
        train = [s for s in syms if s.train]
        if label == "L32":
            # the step is taken two symbols after the first region
            early = [s for s in train if sdiff(s.seq, syms[0].seq, 16) < 2]
            assert not early, f"{label}: tracking-only before the step {early}"
            assert all(s.frame == lock_frame and s.idx != 0 for s in train)
            continue
        assert train and all(s.frame == lock_frame and s.idx != 0 for s in train)
        assert all(s.flags & (1 << wm.FLAG_TRAIN) for s in train)
        assert len(train) >= cfg.K - 1, f"{label}: only {len(train)} tracking-only symbols"
        windowed = {wm.desc_unpack(w["desc"])["seq"] for w in env.windows}
        assert {s.seq for s in train} <= windowed, "tracking-only symbol not windowed"
        reps = {wm.desc_unpack(r["desc"])["seq"]: r for r in env.log_reports()}
        for s in train:
            r = reps[s.seq]
            assert r["demod"] == 0 and wm.desc_unpack(r["desc"])["flags"] & (1 << wm.FLAG_TRAIN)
        assert len(env.log_events("skip")) == 1, "more than the lock frame skipped"
        assert not any(s.train for s in syms if s.frame != lock_frame)


# =============================================================================
# Lock step beyond the move field
# =============================================================================
@cocotb.test()
async def large_lock_step(dut):
    """N 2,048: a first prefix-end error of 140 samples either way is taken
    whole by one symbol, below STEP_MAX, and carried exactly in the move field.
    A preamble takes no part below -128, so a data symbol takes that one and
    its frame is not demodulated."""
    cfg = Cfg(n=3, l=32, b=1, d=1, m=1, k=2)
    for err in (+140, -140):
        env = Env(dut, f"large_lock_step_{'late' if err > 0 else 'early'}")
        await env.start(cfg, backoff=8, hyst=2, avg=2)
        syms, ch, _ = await tracked_run(env, cfg, {}, 3, err=err, avg=2)
        big = [s for s in syms if abs(s.move) > 2]
        assert len(big) == 1 and abs(big[0].move) in range(138, 143), \
            f"step parts {[(s.seq, s.idx, s.move) for s in big]}"
        if big[0].move < wm.PRE_PART_MIN:
            assert big[0].idx != 0, "a preamble took a part below -128"
            assert not any(s.demod for s in syms if s.frame == big[0].frame)
        assert any(s.demod for s in syms)


# =============================================================================
# One data symbol per frame
# =============================================================================
@cocotb.test()
async def single_symbol_frames(dut):
    """K = 1: the preamble after the first region is issued before the step,
    which its data symbol takes, so that frame is skipped with the lock frame
    and demodulation starts at the preamble after it. Its data symbol is
    windowed for tracking alone when its window is still ahead."""
    short = Cfg(n=0, l=4, b=1, d=1, m=1, k=1)
    for err, label in ((-9, "early"), (+5, "late"), (+40, "far")):
        env = Env(dut, f"single_symbol_frames_{label}")
        await env.start(short, backoff=8, hyst=2, avg=2)
        syms, ch, _ = await tracked_run(env, short, {}, 6, err=err, avg=2)
        lock_frame = syms[0].frame
        assert syms[0].first and syms[0].idx == 1 and syms[0].frame == lock_frame
        nxt = [s for s in syms if s.frame == (lock_frame + 1) % (1 << 16)]
        assert [s.idx for s in nxt] == [0, 1], f"{label}: next frame {nxt}"
        windowed = {wm.desc_unpack(w["desc"])["seq"] for w in env.windows}
        assert not nxt[0].demod and nxt[0].seq not in windowed, \
            f"{label}: preamble before the step windowed"
        assert not nxt[1].demod, f"{label}: data symbol of a skipped frame demodulated"
        assert (nxt[1].seq in windowed) == nxt[1].train, f"{label}: tracking-only window"
        assert_isi_free(ch, syms, 12)
        assert len(env.log_events("skip")) == 2, f"{label}: skipped frames " \
                                                 f"{len(env.log_events('skip'))}, expected 2"
        later = [s for s in syms if sdiff(s.frame, nxt[0].frame, 16) > 0]
        assert later and all(s.demod for s in later), f"{label}: later frames not demodulated"


# =============================================================================
# No ISI-free region while tracking
# =============================================================================
@cocotb.test()
async def noisi_tracking(dut):
    """Symbols whose estimate finds no ISI-free region place later windows at
    the prefix end minus the backoff and carry FLAG_NOISI."""
    env = Env(dut, "noisi_tracking")
    await env.start(BASE, backoff=6, hyst=2, avg=1)

    def spread(f, j):
        return 40 if f == 2 else 20
    syms, ch, _ = await tracked_run(env, BASE, {}, 6, spread=spread, backoff=6, avg=1)
    flagged = [s for s in syms if s.flags & (1 << wm.FLAG_NOISI)]
    assert flagged, "no descriptor flagged without an ISI-free region"
    assert any(s.w == BASE.L - 6 for s in flagged)
    reps = [r for r in env.log_reports()
            if env.estimates[wm.desc_unpack(r["desc"])["seq"]][2]]
    assert reps and all(r["spread"] == BASE.L for r in reps)
    assert all(wm.desc_unpack(r["desc"])["flags"] & 1 for r in reps)


@cocotb.test()
async def noisi_subblock_change(dut):
    """L 32, B 32 to L 16, B 16 with no ISI-free region in any estimate: every
    report of the new configuration gives the window at the prefix end minus
    the backoff, from the new preamble on."""
    env = Env(dut, "noisi_subblock_change")
    wide = Cfg(n=0, l=4, b=2, d=1, m=1, k=3)
    narrow = Cfg(n=0, l=2, b=1, d=1, m=1, k=3)
    await env.start(wide, backoff=8, hyst=2, avg=1)
    await tracked_run(env, wide, {3: narrow}, 6, spread=40, backoff=8, avg=1)
    reps = [wm.desc_unpack(r["desc"]) | {"timing": r["timing"]} for r in env.log_reports()]
    new = [r for r in reps if (r["l"], r["b"]) == (narrow.l, narrow.b)]
    assert new and all(r["flags"] & (1 << wm.FLAG_NOISI) for r in new)
    wrong = [(r["seq"], r["timing"]) for r in new if r["timing"] != narrow.L - 8]
    assert not wrong, f"windows of the new configuration not at L - backoff: {wrong}"


@cocotb.test()
async def noisi_prefix_end_error(dut):
    """A schedule left off the true prefix by runs whose end reads early or
    late keeps that error after a change to L = B, where no estimate has an
    ISI-free region and none moves it. The windows follow the best subblock:
    7 samples early at L 8, B 8 they stay inside the prefix, and 4 samples
    late at L 16, B 16 they settle at the backoff before the true prefix end."""
    wide = Cfg(n=0, l=4, b=2, d=1, m=1, k=3)
    cases = (("early", Cfg(n=0, l=1, b=0, d=1, m=1, k=3), -7),
             ("late", Cfg(n=0, l=2, b=1, d=1, m=1, k=3), +4))
    for label, narrow, bias in cases:
        env = Env(dut, f"noisi_prefix_end_error_{label}")
        await env.start(wide, backoff=8, hyst=2, avg=1)

        # runs of the wide frames read their end off by the bias, so the
        # lock step and the decisions keep the schedule off by -bias
        def est(rgn):
            isi, end, noisi, mx, truth = env.channel.estimate(rgn["sched"])
            if noisi:
                return isi, end, noisi, mx
            return isi, end + bias, noisi, mx
        env.est_fn = est

        def spread(f, j):
            return 40 if f >= 3 else 12
        syms, ch, _ = await tracked_run(env, wide, {3: narrow}, 6, spread=spread, backoff=8,
                                        avg=1)
        new = [s for s in syms if s.cfg == narrow and s.demod]
        placed = [s for s in new if s.flags & (1 << wm.FLAG_NOISI)]
        assert placed, f"{label}: no window of the new frames without an ISI-free region"
        offsets = []
        for s in new:
            true, _, _, _ = ch.nearest(s.sched)
            assert sdiff(s.sched, true) == bias, \
                f"{label}: schedule {sdiff(s.sched, true)} from the true prefix, not {bias}"
            offsets.append((s.seq, sdiff(s.wstart, true), s in placed))
        outside = [o for o in offsets if not 0 <= o[1] <= narrow.L]
        assert not outside, f"{label}: windows outside the true prefix {outside}"
        if bias > 0:
            # one sample per symbol towards the target, then held there
            moved = [o[1] for o in offsets if o[2]]
            reached = [k for k, o in enumerate(moved) if o == narrow.L - 8]
            assert reached and all(o == narrow.L - 8 for o in moved[reached[0]:]), \
                f"{label}: windows do not settle at the true prefix end minus 8: {offsets}"


# =============================================================================
# Early best subblock at a change of N
# =============================================================================
ECHO_DELAY = 28


async def early_subblock_run(dut, early, symbols):
    small = Cfg(n=0, l=4, b=0, d=1, m=1, k=4)
    large = Cfg(n=1, l=4, b=0, d=1, m=1, k=4)
    change = 3
    label = f"e {early} at symbols {list(symbols)}"
    env = Env(dut, f"noisi_early_subblock_at_change_{-early}_{len(symbols)}")
    await env.start(small, backoff=8, hyst=2, avg=4)
    hits = []

    # positions on the B/2 grid, as the schedule is exact after the step
    def est(rgn):
        true, c, f, j = env.channel.nearest(rgn["sched"])
        end = sdiff(true, rgn["sched"]) + c.L
        if not rgn["first"] and f == change - 1 and j in symbols:
            end += early
            hits.append(rgn["desc"]["seq"])
        return c.L, c.L, True, end - c.B
    env.est_fn = est

    # the bench stays attached to the DUT after the run, so it must stop
    # answering the regions of the next case
    try:
        syms, ch, _ = await tracked_run(env, small, {change: large}, 6, err=+12, backoff=8,
                                        avg=4)
    finally:
        env.est_enable = False
    assert len(hits) == len(symbols), f"{label}: early estimates at seqs {hits}"
    demod = [s for s in syms if s.demod]
    assert any(s.cfg == large for s in demod), f"{label}: no window after the change"
    assert all(s.flags & (1 << wm.FLAG_NOISI) for s in demod if s.cfg == large), \
        f"{label}: a window after the change placed with an ISI-free region"
    outside = []
    for s in demod:
        true, c, f, j = ch.nearest(s.sched)
        offset = sdiff(s.wstart, true)
        if not ECHO_DELAY <= offset <= c.L:
            outside.append((f, j, s.w, offset))
    if outside:
        raise AssertionError(f"{label}: {len(outside)} windows outside the ISI-free part "
                             f"[{ECHO_DELAY}, {small.L}], first (frame, symbol, w, offset) "
                             f"{outside[:6]}")


@cocotb.test()
async def noisi_early_subblock_at_change(dut):
    """N 256 to 512 at L 32, B 8 with an echo at 28, so no estimate has an
    ISI-free region and the ISI-free part of the prefix is 28 to 32. The best
    subblock ends at the true prefix end, except in the last estimates before
    the change, where it ends 4 to 24 samples early. Every demodulated window
    must start in the ISI-free part."""
    failures = []
    for early, symbols in ((-4, (3,)), (-12, (3,)), (-24, (3,)), (-20, (3, 4))):
        try:
            await early_subblock_run(dut, early, symbols)
        except AssertionError as error:
            dut._log.error(str(error))
            failures.append(str(error))
    if failures:
        raise AssertionError("\n".join(failures))


# =============================================================================
# Prefix-only change keeps lock, with drift frozen after it
# =============================================================================
@cocotb.test()
async def prefix_change_keeps_lock(dut):
    """L 32 to 48 and back at frame boundaries with drift: lock kept, frame
    starts from the old N, L and K, new tag and CFG_NEW on the preamble, and no
    schedule move until the average holds only new-configuration symbols."""
    env = Env(dut, "prefix_change_keeps_lock")
    env.est_latency = BASE.N + 30
    await env.start(BASE, backoff=8, hyst=1, avg=3)
    longer = Cfg(n=0, l=6, b=1, d=1, m=1, k=4)
    plan = {3: longer, 5: BASE}
    syms, ch, model = await tracked_run(env, BASE, plan, 8, ppm=1200.0, hyst=1, avg=3)
    pres = [s for s in syms if s.idx == 0 and s.cfg == longer and s.flags & (1 << wm.FLAG_CFG_NEW)]
    assert pres, "preamble of the new configuration missing"
    c = pres[0]
    frozen = [s for s in syms if c.seq <= s.seq <= c.seq + 3]
    assert all(s.move == (s.w - model.syms[s.seq - 1].w if s.seq > c.seq else s.move)
               for s in frozen), "schedule moved inside the freeze"
    tags = {s.frame: s.tag for s in syms}
    assert all(s.tag == tags[s.frame] for s in syms), "tag changed inside a frame"
    assert_isi_free(ch, syms, 12)


# =============================================================================
# Review case (a): prefix shortened into the delay spread
# =============================================================================
@cocotb.test()
async def review_a_short_prefix(dut):
    """N 1,024, delay spread 128, backoff 32, L 256 to 144: the window moves to
    the middle of the ISI-free run, never into the ISI, and the offset change
    is a window move.
    The spread is measured from the schedule, which may lie a few samples
    early after the lock step, so the offset is checked against the truth."""
    big = Cfg(n=2, l=32, b=1, d=1, m=1, k=2)
    short = Cfg(n=2, l=18, b=1, d=1, m=1, k=2)
    env = Env(dut, "review_a")
    await env.start(big, backoff=32, hyst=2, avg=2)
    syms, ch, model = await tracked_run(env, big, {3: short}, 6, err=+30, spread=128,
                                        backoff=32, avg=2)
    assert_isi_free(ch, syms, 128)
    c = [s for s in syms if s.idx == 0 and s.cfg == short][0]
    prev = model.syms[c.seq - 1]
    true, _, _, _ = ch.nearest(c.sched)
    # the first-window margin may still be released one sample per symbol
    assert 256 - 32 - 8 <= prev.w <= 256 - 32 and 136 <= sdiff(c.wstart, true) <= 138, \
        (prev.w, c.w)
    assert c.move == c.w - prev.w, "offset change not carried in the move field"
    for s in syms:
        if s.seq > c.seq:
            true, _, _, _ = ch.nearest(s.sched)
            assert 136 <= sdiff(s.wstart, true) <= 138, f"window {s.seq} left the ISI-free middle"


# =============================================================================
# Backoff as long as the prefix
# =============================================================================
@cocotb.test()
async def backoff_full_prefix(dut):
    """N 256, L 8, B 8, backoff 8 on a flat channel: the backoff point is the
    prefix start, so every window is placed in the middle of the prefix."""
    short = Cfg(n=0, l=1, b=0, d=1, m=1, k=4)
    env = Env(dut, "backoff_full_prefix")
    await env.start(short, backoff=8, hyst=2, avg=2)
    syms, ch, _ = await tracked_run(env, short, {}, 5, err=+3, spread=0, backoff=8, avg=2)
    demod = [s for s in syms if s.demod]
    assert demod, "no window demodulated"
    assert all(s.w == 4 for s in demod), [(s.seq, s.w) for s in demod if s.w != 4]
    assert_isi_free(ch, syms, 2)


# =============================================================================
# N and L change at one frame
# =============================================================================
@cocotb.test()
async def n_and_l_change(dut):
    """N 256 to 512 with L 32 to 64 at one frame, and back: windows of the new
    size from the new preamble, lock kept."""
    env = Env(dut, "n_and_l_change")
    await env.start(BASE, backoff=8, hyst=2, avg=2, gap_mask=0x0F)
    bigger = Cfg(n=1, l=8, b=1, d=2, m=2, k=3)
    syms, ch, _ = await tracked_run(env, BASE, {3: bigger, 5: BASE}, 7, avg=2)
    sizes = [s.cfg.N for s in syms if s.demod]
    assert 512 in sizes and sizes[-1] == 256
    assert_isi_free(ch, syms, 12)


# =============================================================================
# Backoff and averaging rewritten while tracking
# =============================================================================
@cocotb.test()
async def backoff_slew(dut):
    """A backoff rewrite moves the window one sample per symbol, each step in
    the move field; an averaging-length rewrite starts a new freeze."""
    env = Env(dut, "backoff_slew")
    await env.start(BASE, backoff=4, hyst=2, avg=2)
    writes = []

    async def rewrite():
        await env.wait_groups(4 * 1440)
        await env.write(0x0A4, 14)
        writes.append(("bo", env.cycle()))
        await env.wait_groups(1440)
        await env.write(0x0A0, 3)
        writes.append(("avg", env.cycle()))
    cocotb.start_soon(rewrite())

    def regs(seq):
        cyc = next((r["cycle"] for r in env.log_regions()
                    if wm.desc_unpack(r["desc"])["seq"] == seq), None)
        bo = 14 if writes and cyc is not None and cyc > writes[0][1] else 4
        avg = 3 if len(writes) > 1 and cyc is not None and cyc > writes[1][1] else 2
        return bo, 2, avg
    syms, ch, _ = await tracked_run(env, BASE, {}, 8, ppm=900.0, avg=2, regs=regs)
    ws = [s.w for s in syms]
    # backoff 14 puts the backoff point 6 after the ISI end, inside the guard
    guard = min(12 + BASE.B // 2, (12 + BASE.L) // 2)
    assert BASE.L - 4 in ws and max(BASE.L - 14, guard) in ws
    # the symbol that takes a lock step part takes its offset at once
    for a, b in zip(syms, syms[1:]):
        step_part = abs(b.move - (b.w - a.w)) > 1
        if a.frame == b.frame and a.w != b.w and not step_part:
            assert abs(a.w - b.w) == 1, f"seq {b.seq}: offset {a.w} to {b.w}"
    assert_isi_free(ch, syms, 12)


# =============================================================================
# Review case (b): loss of lock inside a window
# =============================================================================
@cocotb.test()
async def review_b_abort(dut):
    """Loss of lock in the middle of a window completes it with zero groups,
    flags it FLAG_ABORT, then bubbles; open records report with FLAG_ABORT and
    tracking restarts at the next lock."""
    env = Env(dut, "review_b")
    await env.start(BASE, backoff=8, hyst=2, avg=2)
    t0 = env.now() + 400
    ch = Channel(t0, lambda f: BASE, spread=12)
    lock = await lock_on(env, ch, err=+5)
    # lose lock while a window is open and the next one is already queued
    while len(env.windows) < 7:
        await ClockCycles(dut.clk, 64)
    while not (int(dut.u_win.u_fwd.active_q.value) and int(dut.u_win.u_fwd.pend_valid.value)):
        await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    n_win = len(env.windows)
    pend_seq = int(dut.u_win.u_fwd.pend_seq.value)
    dut.drv_ovf.value = 1
    await FallingEdge(dut.clk)
    dut.drv_ovf.value = 0
    lost_cycle = env.cycle()
    await ClockCycles(dut.clk, 4 * 600)
    assert env.log_events("lost"), "overflow did not end the lock"
    assert int(dut.u_win.u_fwd.active_q.value) == 0
    assert len(env.windows) == n_win, "window opened after loss of lock"
    assert not [r for r in env.log_regions() if r["cycle"] > lost_cycle + 2]
    env.check_stream()
    aborted = [r for r in env.log_reports() if r["cycle"] > lost_cycle]
    assert aborted, "open records not closed"
    for r in aborted:
        assert wm.desc_unpack(r["desc"])["flags"] & (1 << wm.FLAG_ABORT)
    by = {wm.desc_unpack(r["desc"])["seq"]: r for r in aborted}
    assert by[pend_seq]["demod"] == 0, "cancelled window reports an SNR"
    seqs = [wm.desc_unpack(r["desc"])["seq"] for r in env.log_reports()]
    assert len(seqs) == len(set(seqs)), "symbol reported twice"
    assert set(seqs) == {wm.desc_unpack(r["desc"])["seq"] for r in env.log_regions()}, \
        "a tracked symbol has no report"
    assert int(dut.zero_groups.value) > 0, "window not completed with zero groups"
    # reacquire at a later preamble
    t1 = t0 + ((sdiff(env.now(), t0) // 1440) + 1) * 1440
    ch2 = Channel(t1, lambda f: BASE, spread=12)
    env.channel = ch2
    await env.found(t1 + 426, t1 - 7)
    await env.wait_time(t1 + 4 * 1440)
    locks = env.log_events("lock")
    assert len(locks) == 2
    new = [r for r in env.log_regions() if r["cycle"] > locks[1]["cycle"]]
    assert new and new[0]["first"] == 1
    env.check_stream()


@cocotb.test()
async def abort_at_issue(dut):
    """Loss of lock in the cycle of a symbol issue: the symbol still open
    before it and the symbol itself are reported in sequence order, both with
    FLAG_ABORT, and the window loaded in that cycle is cancelled."""
    env = Env(dut, "abort_at_issue")
    await env.start(BASE, backoff=8, hyst=2, avg=2)
    env.est_latency = BASE.N + 40        # after the issue of the next symbol
    t0 = env.now() + 400
    ch = Channel(t0, lambda f: BASE, spread=12)
    await lock_on(env, ch, err=+5)
    while len(env.windows) < 7:
        await ClockCycles(dut.clk, 64)

    # The overflow ends the lock at the next edge, the edge that also
    # registers the issue of the symbol in its strobe step.
    strobe = 15
    for _ in range(200_000):
        await FallingEdge(dut.clk)
        if int(dut.u_win.u_sched.state_q.value) != strobe:
            continue
        issued = {wm.desc_unpack(r["desc"])["seq"] for r in env.log_regions()}
        reported = {wm.desc_unpack(r["desc"])["seq"] for r in env.log_reports()}
        if issued - reported and int(dut.u_win.u_sched.frame_demod_q.value):
            break
    else:
        assert False, "no issue of a demodulated symbol with an open record before it"
    new_seq = int(dut.u_win.u_sched.seq_q.value)
    dut.drv_ovf.value = 1
    await FallingEdge(dut.clk)
    dut.drv_ovf.value = 0
    assert int(dut.u_win.iss_valid.value) == 1, "no issue in the cycle of the fall"
    assert int(dut.u_win.seq_lock.value) == 0, "lock did not fall with the issue"
    lost_cycle = env.cycle()
    await ClockCycles(dut.clk, 4 * 600)

    demod = [r for r in env.log_regions() if wm.desc_unpack(r["desc"])["seq"] == new_seq]
    assert demod, "symbol issued at the fall has no region"
    open_seqs = sorted((issued - reported) | {new_seq})
    aborted = [r for r in env.log_reports() if r["cycle"] >= lost_cycle]
    got = [wm.desc_unpack(r["desc"])["seq"] for r in aborted]
    assert got == open_seqs, f"aborted reports {got}, open records {open_seqs}"
    for r in aborted:
        assert wm.desc_unpack(r["desc"])["flags"] & (1 << wm.FLAG_ABORT)
    assert aborted[-1]["demod"] == 0, "window cancelled at the fall reports an SNR"
    seqs = [wm.desc_unpack(r["desc"])["seq"] for r in env.log_reports()]
    assert seqs == sorted(seqs) and len(seqs) == len(set(seqs)), "reports out of order"
    env.check_stream()


# =============================================================================
# Late lock on short frames: the scan crosses a frame boundary
# =============================================================================
@cocotb.test()
async def lock_scan_crossing(dut):
    """K = 1 and a preamble found after the next frame's application point: the
    schedule skips into the next frame, the sequencer takes that frame's
    application point at once, and the first region is a data symbol."""
    short = Cfg(n=0, l=4, b=1, d=1, m=1, k=1)
    env = Env(dut, "lock_scan_crossing")
    await env.start(short, backoff=8, hyst=2, avg=2)
    t0 = env.now() + 400
    ch = Channel(t0, lambda f: short, spread=12)
    tag0 = env.act_tag()
    lock = await lock_on(env, ch, err=-9, frame_delay=540)
    await env.wait_time(t0 + 8 * 576)
    await ClockCycles(dut.clk, 40)
    model = wm.WinModel(frames_const(short, tag0), regs_const(8, 2, 2))
    syms = env.check_against_model(model, lock, t0 - 9, short, tag0, lock["args"][0], 0)
    env.check_stream()
    frame_checks(env, model)
    assert syms[0].first and syms[0].idx == 1 and syms[0].frame == lock["args"][0] + 1
    go = env.log_events("go")
    assert go and go[0]["cycle"] - lock["cycle"] < 64, "passed application point not taken at once"
    # the preamble after the first region is issued before the step, so
    # demodulation starts at the preamble after it
    early = [s for s in syms if s.demod][0]
    assert early.idx == 0 and sdiff(early.seq, syms[0].seq, 16) > 1
    assert_isi_free(ch, syms, 12)


# =============================================================================
# Prefix 256 to 64 to 256 with a long average
# =============================================================================
@cocotb.test()
async def prefix_down_up_long_average(dut):
    """N 1,024, B 16, M 16, L 256 to 64 and back with sampling drift: windows
    stay in the ISI-free region on every symbol and no schedule move uses an
    average that spans a configuration change."""
    big = Cfg(n=2, l=32, b=1, d=1, m=1, k=4)
    small = Cfg(n=2, l=8, b=1, d=1, m=1, k=4)
    env = Env(dut, "prefix_down_up")
    env.est_latency = big.N + 60
    await env.start(big, backoff=16, hyst=1, avg=16)
    syms, ch, model = await tracked_run(env, big, {2: small, 4: big}, 9, err=-40, spread=40,
                                        ppm=150.0, backoff=16, hyst=1, avg=16)
    assert_isi_free(ch, syms, 40)
    changes = [s for s in syms if s.idx == 0 and s.flags & (1 << wm.FLAG_CFG_NEW)]
    assert len(changes) == 2
    for c in changes:
        for s in syms:
            if c.seq < s.seq <= c.seq + 16:
                prev = model.syms[s.seq - 1]
                assert s.move == wm.sat(s.w - prev.w, wm.MOVE_W), \
                    f"schedule moved at {s.seq} in the freeze"
    assert any(s.move == 1 for s in syms if s.seq > changes[-1].seq + 16) or \
        syms[-1].seq <= changes[-1].seq + 17


# =============================================================================
# Drift with estimates on the half-subblock grid
# =============================================================================
@cocotb.test()
async def drift_quantized(dut):
    """A slow sample clock (-1,000 ppm) with prefix-end and ISI-end estimates
    on the B/2 grid: the schedule slips back one sample at a time and never
    hunts by more than the grid step, and windows stay ISI-free."""
    env = Env(dut, "drift_quantized")
    env.est_latency = BASE.N + 40
    await env.start(BASE, backoff=6, hyst=0, avg=2)
    syms, ch, _ = await tracked_run(env, BASE, {}, 10, err=+6, spread=10, ppm=-1000.0,
                                    backoff=6, hyst=0, avg=2, quant=True)
    later = [s for s in syms if s.demod]
    assert sum(1 for s in later if s.move == -1) >= 5, "drift not followed"
    for s in later:
        true, c, f, j = ch.nearest(s.sched)
        assert 0 <= sdiff(s.sched, true) + 8 and sdiff(s.sched, true) <= 8
    assert_isi_free(ch, syms, 10)


# =============================================================================
# Receive-path reset inside a window
# =============================================================================
@cocotb.test()
async def rx_reset_mid_window(dut):
    """A receive-path reset while a window is open stops every push in reset,
    bubbles resume in the first frames after it, the sequence count restarts
    at 0 and the next lock tracks from a widened first region."""
    env = Env(dut, "rx_reset_mid_window")
    await env.start(BASE, backoff=8, hyst=2, avg=2)
    t0 = env.now() + 400
    ch = Channel(t0, lambda f: BASE, spread=12)
    await lock_on(env, ch, err=+4)
    while len(env.windows) < 3:
        await ClockCycles(dut.clk, 64)
    while not int(dut.u_win.u_fwd.active_q.value):
        await FallingEdge(dut.clk)
    for _ in range(37):
        await FallingEdge(dut.clk)
    env.check_stream()
    dut.rx_rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.win_push.value) == 0 and int(dut.win_rgn_valid.value) == 0
        assert int(dut.win_rpt_valid.value) == 0 and int(dut.win_sym_bound.value) == 0
    dut.rx_rst_n.value = 1
    cut = env.cycle()
    env.windows.clear()
    await ClockCycles(dut.clk, 4 * 300)
    assert int(dut.seq_search.value) == 1 and not [r for r in env.log_regions() if r["cycle"] > cut]
    t1 = t0 + ((sdiff(env.now(), t0) // 1440) + 1) * 1440
    env.channel = Channel(t1, lambda f: BASE, spread=12)
    await env.found(t1 + 426, t1 + 11)
    while len(env.log_events("lock")) < 2:
        await ClockCycles(dut.clk, 16)
    lock = env.log_events("lock")[-1]
    await env.wait_time(t1 + 5 * 1440)
    await ClockCycles(dut.clk, 40)
    model = wm.WinModel(frames_const(BASE, env.act_tag()), regs_const(8, 2, 2))
    syms = env.check_against_model(model, lock, t1 + 11, BASE, env.act_tag(), lock["args"][0], 0)
    assert syms[0].seq == 0 and syms[0].first
    env.check_stream()
