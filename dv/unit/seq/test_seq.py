# =============================================================================
# test_seq.py : sequencer tests
# =============================================================================

import pathlib
import sys

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "win"))

import win_model as wm                                  # noqa: E402
from win_model import Cfg, sdiff                         # noqa: E402
from winseq_env import Env, Channel                      # noqa: E402

BASE = Cfg(n=0, l=4, b=1, d=1, m=1, k=4)       # N 256, L 32, B 16, K 4
FRAME = (BASE.K + 1) * (BASE.N + BASE.L)


def variant(i):
    """Schedule-neutral configurations that differ in D and modulation."""
    return Cfg(n=0, l=4, b=1, d=i % 3, m=(i // 3) % 5, k=4)


async def locked(env, err=+9, t_off=400, cfg_of=None):
    t0 = env.now() + t_off
    ch = Channel(t0, cfg_of or (lambda f: BASE), spread=12)
    env.channel = ch
    c = ch.cfg_of(0)
    await env.found(t0 + 3 * c.N // 2 + c.L + 12, t0 + err)
    while not env.log_events("lock"):
        await ClockCycles(env.dut.clk, 16)
    return env.log_events("lock")[-1], ch


async def pulse(env, name):
    await FallingEdge(env.dut.clk)
    getattr(env.dut, name).value = 1
    await FallingEdge(env.dut.clk)
    getattr(env.dut, name).value = 0


async def next_report(env):
    n = len(env.log_events("report"))
    while len(env.log_events("report")) == n:
        await ClockCycles(env.dut.clk, 8)
    return env.log_events("report")[-1]


def app_cycle(env, pre):
    """Cycle of slot 0 of the application-point group, on a gap-free stream."""
    app = (pre - wm.APP_LEAD) % wm.TIME_MOD
    return env.cycle() + 4 * sdiff(app, env.now()) - int(env.dut.slot.value)


def preamble_of(env, frame):
    for r in env.log_regions():
        d = wm.desc_unpack(r["desc"])
        if d["frame"] == frame and d["sym"] == 0:
            return d
    return None


def tags_agree(env):
    """Every region carries the tag of its frame's preamble."""
    tags = {}
    for r in env.log_regions():
        d = wm.desc_unpack(r["desc"])
        if d["sym"] == 0:
            tags[d["frame"]] = d["tag"]
    for r in env.log_regions():
        d = wm.desc_unpack(r["desc"])
        if d["frame"] in tags:
            assert d["tag"] == tags[d["frame"]], f"tag mismatch in frame {d['frame']}"


# =============================================================================
# Commit racing the application point
# =============================================================================
@cocotb.test()
async def commit_race(dut):
    """Commits whose pending state becomes visible 4, 0 and 2 cycles before the
    sequencer's evaluation cycle apply on time; 1 and 4 cycles after apply at
    the next frame with the late flag. Tags agree on every descriptor."""
    env = Env(dut, "commit_race")
    await env.start(BASE, backoff=8, hyst=2, avg=2)
    await locked(env)
    cases = [(-6, False), (-2, False), (0, False), (1, True), (2, True)]
    for n, (delta, late) in enumerate(cases):
        rep = await next_report(env)
        pre = rep["args"][0]
        t0 = app_cycle(env, pre)
        eval_cycle = t0 + 2
        frame = int(dut.seq_frame.value) + 1
        tag = env.act_tag()
        cfg = variant(n + 1)
        await env.commit_at_cycle(cfg, frame, eval_cycle + delta)
        await env.wait_cycle(eval_cycle + 1)
        applies = [e for e in env.log_events("apply") if e["cycle"] >= eval_cycle + delta]
        if not late:
            assert applies and applies[0]["cycle"] == eval_cycle, f"case {delta}: not applied on time"
            assert applies[0]["args"][:2] == [0, (tag + 1) % 16]
            want_frame, flags = frame, 1 << wm.FLAG_CFG_NEW
        else:
            assert not applies, f"case {delta}: applied at a point it missed"
            rep2 = await next_report(env)
            t1 = app_cycle(env, rep2["args"][0]) + 2
            await env.wait_cycle(t1 + 1)
            applies = [e for e in env.log_events("apply") if e["cycle"] >= eval_cycle]
            assert applies and applies[0]["cycle"] == t1, f"case {delta}: late apply missing"
            assert applies[0]["args"][:2] == [1, (tag + 1) % 16]
            want_frame, flags = frame + 1, (1 << wm.FLAG_CFG_NEW) | (1 << wm.FLAG_LATE)
        while preamble_of(env, want_frame) is None:
            await ClockCycles(dut.clk, 16)
        d = preamble_of(env, want_frame)
        assert d["tag"] == (tag + 1) % 16 and (d["d"], d["m"]) == (cfg.d, cfg.m)
        assert d["flags"] & ((1 << wm.FLAG_CFG_NEW) | (1 << wm.FLAG_LATE)) == flags
        prev = preamble_of(env, want_frame - 1)
        if prev is not None:
            assert prev["tag"] == tag
    tags_agree(env)
    env.check_stream()
    assert not env.log_events("lost")


# =============================================================================
# A second commit replaces the first
# =============================================================================
@cocotb.test()
async def commit_replace(dut):
    """Two commits for one frame before its application point: the second is
    applied, with one tag increment."""
    env = Env(dut, "commit_replace")
    await env.start(BASE)
    await locked(env)
    await next_report(env)
    frame = int(dut.seq_frame.value) + 3
    tag = env.act_tag()
    await env.commit(variant(1), frame)
    await env.commit(variant(2), frame)
    while preamble_of(env, frame) is None:
        await ClockCycles(dut.clk, 64)
    d = preamble_of(env, frame)
    assert (d["d"], d["m"]) == (variant(2).d, variant(2).m)
    assert d["tag"] == (tag + 1) % 16
    assert len(env.log_events("apply")) == 1, "one application for two commits"
    tags_agree(env)


# =============================================================================
# Illegal commit
# =============================================================================
@cocotb.test()
async def illegal_commit(dut):
    """A commit that breaks the configuration rules is rejected by the register
    block and never reaches the sequencer, leaving an earlier one pending."""
    env = Env(dut, "illegal_commit")
    await env.start(BASE)
    await locked(env)
    await next_report(env)
    frame = int(dut.seq_frame.value) + 3
    tag = env.act_tag()
    await env.commit(variant(4), frame)
    bad = Cfg(n=0, l=9, b=1, d=1, m=1, k=4)                 # L 72 > N/4
    assert not bad.legal(env.log2_nmax)
    await env.commit(bad, frame - 1)
    assert int(dut.u_regs.reg_pend_frame.value) == frame
    bad_n = Cfg(n=env.log2_nmax - 7, l=4, b=1, d=1, m=1, k=4)  # N above the build
    await env.commit(bad_n, frame - 1)
    assert int(dut.u_regs.reg_pend_frame.value) == frame
    while preamble_of(env, frame) is None:
        await ClockCycles(dut.clk, 64)
    assert len(env.log_events("apply")) == 1
    assert (preamble_of(env, frame)["d"], preamble_of(env, frame)["m"]) == (variant(4).d, variant(4).m)
    assert preamble_of(env, frame)["tag"] == (tag + 1) % 16
    assert preamble_of(env, frame - 1)["tag"] == tag
    assert all(wm.desc_unpack(r["desc"])["l"] == BASE.l for r in env.log_regions())


# =============================================================================
# Soft reset with a pending commit
# =============================================================================
@cocotb.test()
async def soft_reset_pending(dut):
    """A receive-path reset in mid-frame keeps the pending configuration in the
    register block. Frame timing is lost with the reset, so the sequencer
    applies it when the search starts, and the receiver reacquires in it."""
    env = Env(dut, "soft_reset_pending")
    await env.start(BASE)
    lock, ch = await locked(env)
    await next_report(env)
    frame = int(dut.seq_frame.value) + 4
    tag = env.act_tag()
    await env.commit(variant(5), frame)
    await env.wait_groups(300)
    await FallingEdge(dut.clk)
    assert int(dut.u_regs.reg_pend_valid.value) == 1
    dut.rx_rst_n.value = 0
    await ClockCycles(dut.clk, 5)
    await FallingEdge(dut.clk)
    dut.rx_rst_n.value = 1
    reset_cycle = env.cycle()
    assert int(dut.seq_lock.value) == 0 and int(dut.win_push.value) == 0
    await ClockCycles(dut.clk, 40)
    assert int(dut.u_regs.reg_pend_valid.value) == 0
    applies = [e for e in env.log_events("apply") if e["cycle"] >= reset_cycle]
    assert len(applies) == 1 and applies[0]["args"][0] == 0
    assert env.act_tag() == (tag + 1) % 16 and env.act_cfg() == variant(5)
    # the restart may merge with the enable's search start into one pulse
    searches = [e for e in env.log_events("search") if e["cycle"] >= applies[0]["cycle"] - 1]
    assert searches and int(dut.seq_search.value) == 1, "search not restarted after the application"
    # reacquire in the new configuration
    n_rgn = len(env.log_regions())
    t1 = ch.t0 + ((sdiff(env.now(), ch.t0) // FRAME) + 1) * FRAME
    env.channel = Channel(t1, lambda f: variant(5), spread=12)
    await env.found(t1 + 426, t1 + 3)
    await env.wait_time(t1 + 3 * FRAME)
    new = env.log_regions()[n_rgn:]
    assert new and new[0]["first"] == 1
    assert all(wm.desc_unpack(r["desc"])["tag"] == (tag + 1) % 16 for r in new)
    assert wm.desc_unpack(new[0]["desc"])["seq"] == 0, "sequence count not reset"


# =============================================================================
# Loss of lock
# =============================================================================
@cocotb.test()
async def lol_missed_preambles(dut):
    """One missed preamble between confirmed ones keeps lock; three in a row
    (the programmed count) lose it and restart the search."""
    env = Env(dut, "lol_missed")
    await env.start(BASE, lol=3)
    lock, ch = await locked(env)
    f0 = lock["args"][0]
    pattern = {f0 + 1: False, f0 + 2: True, f0 + 3: False, f0 + 4: False, f0 + 5: False}
    env.chk_fn = lambda frame, seq: pattern.get(frame, True)
    await env.wait_time(ch.t0 + 7 * FRAME)
    misses = env.log_events("miss")
    lost = env.log_events("lost")
    assert len(misses) == 4, misses
    assert len(lost) == 1 and lost[0]["cycle"] == misses[3]["cycle"]
    assert [e for e in env.log_events("search") if e["cycle"] >= lost[0]["cycle"]]
    assert int(dut.seq_lock.value) == 0 and int(dut.seq_demod.value) == 0
    assert not [r for r in env.log_regions() if r["cycle"] > lost[0]["cycle"] + 2]


@cocotb.test()
async def lol_overflow_and_power(dut):
    """Input overflow and loss of power each end the lock at once."""
    env = Env(dut, "lol_ovf_lop")
    await env.start(BASE)
    for n, name in enumerate(("drv_ovf", "drv_lop")):
        lock, ch = await locked(env, t_off=400)
        await env.wait_groups(2 * FRAME)
        before = len(env.log_events("lost"))
        await pulse(env, name)
        await ClockCycles(dut.clk, 3)
        assert len(env.log_events("lost")) == before + 1, f"{name} kept the lock"
        assert int(dut.seq_search.value) == 1
        await env.wait_groups(50)


# =============================================================================
# Pending configuration during search
# =============================================================================
@cocotb.test()
async def stranded_pending(dut):
    """N 256 to 512 committed for frame F, lock lost two frames earlier: the
    frame count keeps running in search and the configuration is applied at
    F's application point, after which the search restarts in the new
    configuration and locks on the new frames."""
    env = Env(dut, "stranded")
    await env.start(BASE)
    new = Cfg(n=1, l=8, b=1, d=1, m=1, k=2)
    lock, ch = await locked(env)
    f_lock = lock["args"][0]
    target = f_lock + 4
    tx_target = target - f_lock
    ch = Channel(ch.t0, lambda f: new if f >= tx_target else BASE, spread=12)
    env.channel = ch
    await next_report(env)
    tag = env.act_tag()
    await env.commit(new, target)
    while int(dut.seq_frame.value) < target - 2:
        await ClockCycles(dut.clk, 64)
    await env.wait_groups(400)
    await pulse(env, "drv_ovf")
    lost = env.log_events("lost")[-1]
    pre_target = ch.t0 + tx_target * FRAME
    await env.wait_time(pre_target)
    applies = [e for e in env.log_events("apply") if e["cycle"] > lost["cycle"]]
    assert len(applies) == 1, "pending configuration stranded in search"
    a = applies[0]
    assert a["args"][0] == 0 and a["args"][2] == target - 1
    # The flywheel runs on from the last preamble position window control
    # reported, which the lock step may leave up to B/2 early.
    reports = [e for e in env.log_events("report") if e["cycle"] < lost["cycle"]]
    last_pre = reports[-1]["args"][0]
    frames_on = round(sdiff(pre_target, last_pre) / FRAME)
    point = (last_pre + frames_on * FRAME - wm.APP_LEAD) % wm.TIME_MOD
    assert abs(sdiff(last_pre + frames_on * FRAME, pre_target)) <= BASE.B // 2
    assert abs(sdiff(a["now"], point)) <= 2, "applied away from its point"
    assert env.act_cfg() == new and env.act_tag() == (tag + 1) % 16
    assert [e for e in env.log_events("search") if e["cycle"] >= a["cycle"]]
    # the search in the new configuration finds the frame after the target
    n_rgn = len(env.log_regions())
    nf = (new.K + 1) * (new.N + new.L)
    await env.found(pre_target + nf + 3 * new.N // 2 + new.L + 12, pre_target + nf - 4)
    await env.wait_time(pre_target + 4 * nf)
    relock = env.log_events("lock")[-1]
    assert relock["args"][0] == target + 1, "frame count not kept through search"
    regions = env.log_regions()[n_rgn:]
    assert regions and all(wm.desc_unpack(r["desc"])["n"] == new.n for r in regions)
    assert all(wm.desc_unpack(r["desc"])["tag"] == (tag + 1) % 16 for r in regions)
    env.check_stream()


@cocotb.test()
async def search_commit_rules(dut):
    """In search a commit applies at once and restarts the search before the
    first lock, when it is immediate, or when its target has passed (late)."""
    env = Env(dut, "search_rules")
    await env.start(BASE)
    await ClockCycles(dut.clk, 100)
    # before the first lock
    n = len(env.log_events("apply"))
    await env.commit(variant(1), 50)
    await ClockCycles(dut.clk, 8)
    a = env.log_events("apply")[n:]
    assert len(a) == 1 and a[0]["args"][0] == 0
    assert [e for e in env.log_events("search") if e["cycle"] > a[0]["cycle"]]
    # lock, then lose it
    lock, ch = await locked(env)
    await env.wait_groups(2 * FRAME)
    await pulse(env, "drv_ovf")
    await ClockCycles(dut.clk, 8)
    cur = int(dut.seq_frame.value)
    # target already passed
    n = len(env.log_events("apply"))
    await env.commit(variant(2), cur)
    await ClockCycles(dut.clk, 8)
    a = env.log_events("apply")[n:]
    assert len(a) == 1 and a[0]["args"][0] == 1, "passed target not applied late at once"
    # immediate
    n = len(env.log_events("apply"))
    await env.commit(variant(3), cur + 100, now=True)
    await ClockCycles(dut.clk, 8)
    a = env.log_events("apply")[n:]
    assert len(a) == 1 and a[0]["args"][0] == 0, "immediate commit not applied at once"
    # a future target waits for its point
    n = len(env.log_events("apply"))
    await env.commit(variant(4), cur + 3)
    await ClockCycles(dut.clk, 64)
    assert len(env.log_events("apply")) == n
    assert int(dut.seq_frame.value) <= cur + 2


@cocotb.test()
async def relock_frame_count(dut):
    """A short loss of lock keeps the frame numbering of the transmitter: the
    frame found after it gets the number the flywheel gave it."""
    env = Env(dut, "relock_count")
    await env.start(BASE)
    lock, ch = await locked(env)
    f0 = lock["args"][0]
    await env.wait_groups(int(2.3 * FRAME))
    await pulse(env, "drv_ovf")
    # reacquire transmitter frame 4
    t4 = ch.t0 + 4 * FRAME
    await env.found(t4 + 3 * BASE.N // 2 + BASE.L + 12, t4 + 6)
    await env.wait_time(t4 + 3 * FRAME)
    relock = env.log_events("lock")[-1]
    assert relock["args"][0] == f0 + 4, (relock, f0)
    for r in env.log_regions():
        d = wm.desc_unpack(r["desc"])
        true, c, f, j = ch.nearest(r["sched"])
        assert d["frame"] == f + f0 and d["sym"] == j
