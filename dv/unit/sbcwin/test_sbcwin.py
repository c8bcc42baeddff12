# =============================================================================
# test_sbcwin.py : window and delay-spread figures with the real window control
# =============================================================================

import pathlib
import sys

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, with_timeout

from vzmodel import sbc as model

# stream and channel generation are shared with the correlator testbench
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "sbc"))
import sbc_stim as stim  # noqa: E402

# register offsets (rtl/include/vz_regmap.vh)
RA_CTRL, RA_SBC_AVG = 0x004, 0x0A0
RA_WIN_BACKOFF, RA_WIN_HYST = 0x0A4, 0x0A8

# default configuration after reset: N 1,024, L 256, B 16, K 16
N, L, B, K = 1024, 256, 16, 16
NCODE, LCODE, BCODE = 2, 32, 1
CFG_N_MASK, CFG_L_SHIFT, CFG_L_MASK, CFG_B_SHIFT = 0x7, 3, 0xFF, 11

MODE_DEFAULT, T2_DEFAULT = stim.default_programming()
AVG, BACKOFF, HYST = 4, 8, 2
SNR_DB = 15.0
LEVEL_DB = -13.0
ACQ_ERR = 24             # timing error of the acquisition stand-in, groups
FOUND_LAG = N + L + 8    # report of a preamble after its true prefix start
LEAD = 400
T0 = 0xFFFB_0000         # the time base wraps during the run
FLAG_ABORT = 2
FLAG_TRAIN = 6
ST_ISSUE_FIRST = 8       # first issue state of the schedule (rtl/win/vz_win_sched.v)


def signed(v, w):
    return model.wrap(v, w)


async def apb_write(dut, addr, data):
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
        ready = int(dut.apb_pready.value)
        err = int(dut.apb_pslverr.value)
        await FallingEdge(dut.clk)
        if ready:
            break
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    assert not err, f"APB write to {addr:#x} failed"


def write_stimulus(folder, st, pre_times, groups, refs):
    lines = [f"{(int(st.q[g, 0]) & 0xFFFF) << 16 | (int(st.i[g, 0]) & 0xFFFF):08x}"
             for g in range(groups)]
    (folder / "sbcwin_stim.hex").write_text("\n".join(lines) + "\n")
    (folder / "sbcwin_pre.hex").write_text("\n".join(f"{t:08x}" for t in pre_times) + "\n")
    words = [num | (num_exp & 0xFF) << 16 | den << 24 | (den_exp & 0xFF) << 40
             for (num, num_exp), (den, den_exp) in refs]
    (folder / "sbcwin_ref.hex").write_text("\n".join(f"{w:012x}" for w in words) + "\n")
    (folder / "sbcwin_cfg.hex").write_text("\n".join(f"{v:08x}" for v in (
        groups, T0, len(pre_times), ACQ_ERR, FOUND_LAG, 0, 0, 0)) + "\n")


def read_rows(folder, name):
    text = (folder / name).read_text()
    return [line.split() for line in text.split("\n") if line.strip()]


def clamp_avg(value):
    return min(max(value, 1), 16)


async def setup(dut, frames):
    """Stream, registers and enable; returns the stream and channel."""
    rng = np.random.default_rng(2024)
    ch = stim.exponential(rng)
    st = stim.build_stream(rng, [(N, L)] * (frames * (K + 1)), 1, ch, SNR_DB, lead=LEAD,
                           tail=N + L)
    pre_times = [(T0 + int(p)) % model.TIME_MOD for p in st.prefix[::K + 1]]
    # plateau references of the preambles, found and checked, through the same channel
    refs = stim.preamble_references(np.random.default_rng(2025), ch, SNR_DB, N, L,
                                    len(pre_times) + 1)
    write_stimulus(pathlib.Path.cwd(), st, pre_times, st.i.shape[0], refs)

    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for sig in ("apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata", "start"):
        getattr(dut, sig).value = 0
    dut.rst_n.value = 0
    dut.rx_rst_n.value = 0
    # longer than the eight-cycle history of the bound checkers
    await ClockCycles(dut.clk, 16)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.rx_rst_n.value = 1
    await apb_write(dut, RA_SBC_AVG, AVG)
    await apb_write(dut, RA_WIN_BACKOFF, BACKOFF)
    await apb_write(dut, RA_WIN_HYST, HYST)
    cfg = int(dut.u_regs.reg_act_cfg.value)
    assert (cfg & CFG_N_MASK, (cfg >> CFG_L_SHIFT) & CFG_L_MASK, (cfg >> CFG_B_SHIFT) & 3) == \
        (NCODE, LCODE, BCODE), f"reset configuration {cfg:#x}"
    await apb_write(dut, RA_CTRL, 1)
    await ClockCycles(dut.clk, 8)
    dut.start.value = 1
    return st, ch


async def finish(dut, st):
    groups = st.i.shape[0]
    await with_timeout(RisingEdge(dut.done), 4 * 2 * (groups + 400) + 10000, "ns")
    await ClockCycles(dut.clk, 2)
    folder = pathlib.Path.cwd()
    rec = {name: read_rows(folder, f"sbcwin_{name}.txt")
           for name in ("ev", "rgn", "est", "win", "rpt", "ref")}
    # tracking-only windows of the lock frame are not demodulated
    train = [w for w in rec["win"] if (int(w[8], 16) >> FLAG_TRAIN) & 1]
    rec["win"] = [w for w in rec["win"] if not (int(w[8], 16) >> FLAG_TRAIN) & 1]
    rpt_by_seq = {int(r[1]): r for r in rec["rpt"]}
    for w in train:
        r = rpt_by_seq.get(int(w[1]))
        assert r is None or (int(r[6]) == 0 and (int(r[7], 16) >> FLAG_TRAIN) & 1), \
            f"tracking-only window {w[1]} reported as demodulated"
    rec["train"] = train
    return rec


def check_estimates(dut, st, rec, avg_of=None):
    """Every estimate against the model on the regions window control issued,
    with M as sampled at each region's strobe. Returns estimates by seq."""
    num_ant = int(dut.NUM_ANT.value)
    sbc = model.Sbc(num_ant, int(dut.LOG2_NMAX.value))
    stream = (st.i[:, :num_ant], st.q[:, :num_ant], T0)
    est_by_seq = {int(e[1]): e for e in rec["est"]}
    assert [int(e[1]) for e in rec["est"]] == sorted(est_by_seq), "estimates out of order"
    last_group = (T0 + st.i.shape[0] - 1) % model.TIME_MOD
    checked = 0
    bad = 0
    m_bad = []
    # references in strobe order, each with the TD bus time of its strobe
    refs = [(int(f[1], 16), ((int(f[2], 16), signed(int(f[3], 16), 8)),
                             (int(f[4], 16), signed(int(f[5], 16), 8)))) for f in rec["ref"]]
    for r in rec["rgn"]:
        seq, first, tag = int(r[1]), int(r[4]), int(r[8], 16)
        start, end, sched = int(r[5], 16), int(r[6], 16), int(r[7], 16)
        avg = clamp_avg(int(r[9]))
        mode, thresh = int(r[12]), int(r[13])
        # a reference strobed before the region's correlation start serves it
        while refs and model.time_diff(refs[0][0], (start + N) % model.TIME_MOD) < 0:
            sbc.take_reference(refs.pop(0)[1])
        # both units take the M of the register in the strobe cycle
        if (avg, avg) != (int(r[10]), int(r[11])):
            m_bad.append(seq)
            dut._log.error("region seq %d: register M %d, window control M %s, correlator M %s",
                           seq, avg, r[10], r[11])
        rgn = model.Region(start=start, end=end, sched=sched, ncode=NCODE, lcode=LCODE,
                           bcode=BCODE, seq=seq, tag=tag, first=bool(first))
        if model.time_diff(last_group, end) < N + 8:
            continue
        want = sbc.region(stream, rgn, thresh, avg, (1 << num_ant) - 1, mode)
        got = est_by_seq.get(seq)
        assert got is not None, f"no estimate for region seq {seq}"
        key = (int(got[1]), int(got[2]), signed(int(got[3], 16), 16),
               signed(int(got[4], 16), 16), signed(int(got[5], 16), 16), int(got[6]),
               int(got[7]), signed(int(got[8], 16), 32))
        checked += 1
        if key != want.key():
            bad += 1
            if bad < 10:
                dut._log.error("estimate seq %d: unit %s model %s", seq, key, want.key())
    dut._log.info("%d estimates of %d regions checked against the model", checked,
                  len(rec["rgn"]))
    assert not m_bad, f"window control or correlator took another M for regions {m_bad}"
    assert bad == 0 and checked >= len(rec["rgn"]) - 2
    return est_by_seq


def window_offsets(st, rec, lock_frame, count):
    """Window start of the first count windows relative to the true prefix start."""
    prefix = np.array(st.prefix)
    offsets = []
    for w in rec["win"][:count]:
        seq, frame, sym = int(w[1]), int(w[2]), int(w[3])
        g = model.time_diff(int(w[4], 16), T0)
        assert (signed(int(w[5], 16), 16), signed(int(w[6], 16), 16)) == \
            (int(st.i[g, 0]), int(st.q[g, 0])), f"window {seq} sample is not group {g}"
        k = (frame - lock_frame) * (K + 1) + sym
        if k >= prefix.size:
            # scheduled past the end of the stream, into its noise tail
            continue
        true = int(prefix[k])
        assert true <= g < true + N + L, f"window {seq} starts outside symbol {k}"
        offsets.append(g - true)
    return np.array(offsets)


def lock_frame_of(dut, rec):
    kinds = [e[1] for e in rec["ev"]]
    dut._log.info("sequencer events: %s", kinds)
    assert kinds == ["lock"], "exactly one lock and no loss or missed preamble"
    return int(rec["ev"][0][2])


@cocotb.test()
async def window_and_spread_figures(dut):
    """Exponential channel at 15 dB through the correlator, window control,
    sequencer and registers: estimates against the model, window start against
    the true prefix start, delay spread of the report half."""
    num_ant = int(dut.NUM_ANT.value)
    frames = 17 if num_ant == 2 else 3
    counted = 256 if num_ant == 2 else 32
    st, ch = await setup(dut, frames)
    rec = await finish(dut, st)
    d_ref = ch.residual_delay(LEVEL_DB)
    d_max = ch.max_delay
    lock_frame = lock_frame_of(dut, rec)
    est_by_seq = check_estimates(dut, st, rec)
    programming = {(int(r[12]), int(r[13])) for r in rec["rgn"]}
    assert programming == {(MODE_DEFAULT, T2_DEFAULT)}, f"mode and level {programming}"
    assert rec["ref"], "no plateau reference strobed"

    # windows against the true prefix starts
    assert len(rec["win"]) >= counted, f"{len(rec['win'])} windows, {counted} needed"
    offsets = window_offsets(st, rec, lock_frame, counted)
    inside = (offsets >= d_max) & (offsets <= L)
    window_pct = 100.0 * inside.mean()
    values, counts = np.unique(offsets, return_counts=True)

    # delay spread of the report half for the same symbols
    seqs = [int(w[1]) for w in rec["win"][:counted]]
    rpt_by_seq = {int(r[1]): r for r in rec["rpt"]}
    spreads = []
    for seq in seqs:
        r = rpt_by_seq.get(seq)
        assert r is not None, f"no report for windowed seq {seq}"
        assert not (int(r[7], 16) >> FLAG_ABORT) & 1 and int(r[6]) == 1
        spread = signed(int(r[5], 16), 16)
        e = est_by_seq[seq]
        isi, end, noisi = signed(int(e[4], 16), 16), signed(int(e[5], 16), 16), int(e[6])
        # the ISI end from the schedule, moved only when the schedule is late
        rule = min(L, max(0, isi - min(end - L, 0)))
        assert spread == (L if noisi else rule), f"report spread of seq {seq}"
        spreads.append(spread)
    spreads = np.array(spreads)
    spread_pct = 100.0 * np.mean((spreads >= d_ref) & (spreads <= d_ref + B))
    s_values, s_counts = np.unique(spreads, return_counts=True)

    dut._log.info("FIGURE channel: reference delay spread %d (%.0f dB), largest path delay %d",
                  d_ref, LEVEL_DB, d_max)
    dut._log.info("FIGURE window start from the true prefix start: %s",
                  dict(zip(values.tolist(), counts.tolist())))
    dut._log.info("FIGURE window in the ISI-free region [%d, %d]: %.1f %% of %d symbols "
                  "(target 99 %%)", d_max, L, window_pct, counted)
    dut._log.info("FIGURE report delay spread: %s", dict(zip(s_values.tolist(), s_counts.tolist())))
    dut._log.info("FIGURE report delay spread in [D_ref, D_ref + B] = [%d, %d]: %.1f %% of %d "
                  "symbols (target 95 %%)", d_ref, d_ref + B, spread_pct, counted)
    dut._log.info("FIGURE report delay spread against the largest path delay %d: mean %.1f, "
                  "%.1f %% within [%d, %d]", d_max, spreads.mean(),
                  100.0 * np.mean((spreads >= d_max) & (spreads <= d_max + B)), d_max, d_max + B)
    assert window_pct >= 99.0, "window target missed"


async def write_in_issue(dut, value):
    """Writes M so that it lands after window control has started the issue of
    a region and before the region's strobe. Returns the register value at the
    issue start, the cycles from the issue start to the strobe and from the
    landing of the write to the strobe."""
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.u_win.u_sched.state_q.value) == ST_ISSUE_FIRST:
            break
    before = int(dut.reg_sbc_avg.value)
    issue_cycle = int(dut.cycle.value)
    write = cocotb.start_soon(apb_write(dut, RA_SBC_AVG, value))
    landed = None
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if landed is None and int(dut.reg_sbc_avg.value) == value:
            landed = int(dut.cycle.value)
        if int(dut.win_rgn_valid.value):
            break
    strobe = int(dut.cycle.value)
    await write
    assert landed is not None, "write did not land before the strobe"
    return before, strobe - issue_cycle, strobe - landed


@cocotb.test()
async def avg_rewrite_tracking(dut):
    """M rewritten while tracking, between a region's strobe and its correlation
    start, and inside the issue of a region a few cycles before its strobe:
    correlator and window control take the same M for every region, the
    estimates follow the model with that M, and the windows stay ISI-free."""
    frames = 3
    st, ch = await setup(dut, frames)
    # (issued regions before the write, new M, inside the issue)
    writes = [(16, 2, False), (24, 6, True), (32, 16, False), (42, 3, True)]
    count = 0
    raced = []
    for after, value, in_issue in writes:
        while count < after:
            await RisingEdge(dut.u_win.win_rgn_valid)
            count += 1
        if in_issue:
            before, span, lead = await write_in_issue(dut, value)
            count += 1
            dut._log.info("M %d (was %d) lands %d cycles before the strobe of region %d, "
                          "whose issue started %d cycles before it", value, before, lead,
                          count, span)
            assert before != value and 0 < lead < span, "write missed the issue window"
            raced.append(count)
        else:
            # 200 groups after the strobe, before the correlation start
            await ClockCycles(dut.clk, 800)
            await apb_write(dut, RA_SBC_AVG, value)
    rec = await finish(dut, st)
    lock_frame = lock_frame_of(dut, rec)
    check_estimates(dut, st, rec)
    used = [clamp_avg(int(r[9])) for r in rec["rgn"]]
    dut._log.info("M per region: %s", used)
    assert set(used) == {AVG, 2, 6, 16, 3}
    # the regions issued across a write take the new M in both units
    for k in raced:
        r = rec["rgn"][k - 1]
        assert clamp_avg(int(r[9])) == int(r[10]) == int(r[11]) != used[k - 2], \
            f"region {k}: M {r[9:12]} after {used[k - 2]}"
    offsets = window_offsets(st, rec, lock_frame, len(rec["win"]))
    dut._log.info("window starts from the true prefix start: %s",
                  dict(zip(*[v.tolist() for v in np.unique(offsets, return_counts=True)])))
    assert np.all((offsets >= ch.max_delay) & (offsets <= L)), "window left the ISI-free region"
