# =============================================================================
# test_sbc.py : subblock correlator tests
# =============================================================================

import numpy as np
import cocotb
from cocotb.triggers import RisingEdge

from vzmodel import sbc as model
import sbc_stim as stim
from sbc_run import compare, expected, play, read_taps

LEVEL_DB = -13.0
MODE_DEFAULT, T2_DEFAULT = stim.default_programming()


def build(dut):
    return int(dut.NUM_ANT.value), int(dut.LOG2_NMAX.value)


def default_programming(dut, plan):
    """SBC_MODE and SBC_THRESH at their reset values for the whole run."""
    plan.mode[:] = MODE_DEFAULT
    plan.thresh[:] = T2_DEFAULT


def track(plan, b, first_sym=0, seq0=0, first=False, widen=0):
    """Regions for every symbol from first_sym on, lock from the first issue."""
    for s in range(first_sym, len(plan.stream.prefix)):
        plan.region(s, b, seq=seq0 + s, first=(first and s == first_sym), widen=widen)
    plan.lock[plan.issue_frames[0] - 8:] = 1


# -----------------------------------------------------------------------------
# Taps and lag switch
# -----------------------------------------------------------------------------
@cocotb.test()
async def taps_and_lag(dut):
    """Taps against the stream, lag switch at a region start, gaps in the stream."""
    num_ant, log2_nmax = build(dut)
    rng = np.random.default_rng(5)
    syms = [(512, 64)] * 4 + [(256, 32)] * 4
    st = stim.build_stream(rng, syms, num_ant, stim.paths([0, 5], [0, -6]), 30)
    plan = stim.Plan(st, t0=0xFFFF_F000, num_ant=num_ant, log2_nmax=log2_nmax)
    plan.act_n[:] = 1
    plan.add_gaps(rng, 0.1)
    track(plan, 16)
    got = await play(dut, plan, cap_taps=True)
    # the last region at N 512 is still correlating when the taps switch to 256
    assert compare(dut._log, got, expected(plan)) == 0

    taps = read_taps()
    times = np.array([plan.time(g) for g in range(st.i.shape[0])])
    starts = [(plan.issue_frames[k], r.start, r.n) for k, r in enumerate(plan.regions)]
    lags = model.tap_lags(times, plan.lock, 256 << plan.act_n, starts)
    checked = 0
    bad = 0
    for t, slot, ci, cq, hi, hq, fi, fq in taps:
        g = model.time_diff(int(t), plan.t0)
        assert 0 <= g < st.i.shape[0], f"tap time {t:08x} outside the stream"
        assert slot < num_ant
        lag = int(lags[g])
        want = [st.i[g, slot], st.q[g, slot]]
        if g - lag >= 16:
            want += [st.i[g - lag // 2, slot], st.q[g - lag // 2, slot],
                     st.i[g - lag, slot], st.q[g - lag, slot]]
            got = [ci, cq, hi, hq, fi, fq]
        else:
            got = [ci, cq]
        got = [model.wrap(int(v), 16) for v in got]
        if got != [int(v) for v in want]:
            bad += 1
            if bad < 10:
                dut._log.error("tap group %d slot %d lag %d: %s vs %s", g, slot, lag, got, want)
        checked += 1
    switch = int(np.nonzero(np.diff(lags))[0][0]) + 1
    dut._log.info("%d taps checked, lag switch at group %d", checked, switch)
    assert bad == 0
    assert checked > 1000
    assert lags[-1] == 256 and lags[switch - 1] == 512


# -----------------------------------------------------------------------------
# Worked case of the reference paper
# -----------------------------------------------------------------------------
@cocotb.test()
async def worked_case(dut):
    """N 1,024, L 256, B 16, delay spread 128: ISI region of eight subblocks."""
    num_ant, log2_nmax = build(dut)
    rng = np.random.default_rng(7)
    ch = stim.paths([0, 64, 128], [0, -3, -3])
    st = stim.build_stream(rng, [(1024, 256)] * 10, 1, ch, 30)
    plan = stim.Plan(st, t0=1000, num_ant=num_ant, log2_nmax=log2_nmax)
    plan.ant_en[:] = 1
    plan.avg[:] = 4
    track(plan, 16)
    got = await play(dut, plan)
    want = expected(plan)
    assert compare(dut._log, got, want) == 0
    for k, e in enumerate(want):
        spread = model.delay_spread(e.isi, e.end, 256)
        dut._log.info("seq %d isi %d end %d max %d spread %d (%d subblocks)",
                      e.seq, e.isi, e.end, e.max, spread, spread // 16)
        # the four-symbol average is full from the fourth symbol on
        if k >= 3:
            assert not e.noisi and e.isi == 128 and e.end == 256 and spread // 16 == 8


# -----------------------------------------------------------------------------
# Delay spread off the subblock grid, and equal to L
# -----------------------------------------------------------------------------
@cocotb.test()
async def spread_off_grid_and_full(dut):
    """Delay spread 100 (not a multiple of B) and delay spread equal to L."""
    num_ant, log2_nmax = build(dut)
    rng = np.random.default_rng(9)
    st = stim.build_stream(rng, [(1024, 256)] * 8, 1, stim.paths([0, 100], [0, 0]), 30)
    plan = stim.Plan(st, t0=77, num_ant=num_ant, log2_nmax=log2_nmax)
    plan.ant_en[:] = 1
    plan.avg[:] = 4
    track(plan, 16)
    got = await play(dut, plan)
    want = expected(plan)
    assert compare(dut._log, got, want) == 0
    for k, e in enumerate(want):
        spread = model.delay_spread(e.isi, e.end, 256)
        dut._log.info("spread 100: isi %d end %d estimate %d", e.isi, e.end, spread)
        if k >= 3:
            assert 100 <= spread <= 116 and not e.noisi

    st = stim.build_stream(rng, [(256, 64)] * 6, num_ant, stim.paths([0, 64], [0, 0]), 30)
    plan = stim.Plan(st, t0=5, num_ant=num_ant, log2_nmax=log2_nmax)
    plan.act_n[:] = 0
    track(plan, 8)
    got = await play(dut, plan)
    want = expected(plan)
    assert compare(dut._log, got, want) == 0
    for e in want:
        dut._log.info("spread L: noisi %d isi %d end %d cfo_ok %d", e.noisi, e.isi, e.end, e.cfo_ok)
        assert e.noisi and e.isi == 64 and e.end == 64 and not e.cfo_ok
        assert model.delay_spread(e.isi, e.end, 64) == 64


# -----------------------------------------------------------------------------
# Threshold and average length rewritten while tracking
# -----------------------------------------------------------------------------
@cocotb.test()
async def thresh_rewrite(dut):
    """Threshold and M rewritten between a region's strobe and its correlation
    start, and inside a correlation: each region uses the values of its strobe."""
    num_ant, log2_nmax = build(dut)
    rng = np.random.default_rng(11)
    ch = stim.exponential(rng)
    st = stim.build_stream(rng, [(512, 128)] * 15, num_ant, ch, 12)
    plan = stim.Plan(st, t0=0x7FFF_FF00, num_ant=num_ant, log2_nmax=log2_nmax)
    plan.act_n[:] = 1
    plan.avg[:] = 3
    track(plan, 16)
    # (region, groups after its strobe, threshold, M)
    # the last write takes M from 1 to 16 with the history kept across the
    # region, so the M of that region alone decides its average
    writes = [(2, 20, 64000, 3), (4, 100, 20000, 5), (6, 300, 60000, 2),
              (8, 40, 52000, 4), (9, 700, 45000, 1), (12, 30, 45000, 16)]
    for k, after, thresh, avg in writes:
        g = plan.issue_frames[k] + after
        plan.thresh[g:] = thresh
        plan.avg[g:] = avg
    got = await play(dut, plan)
    want = expected(plan)
    used = [(plan.reg_at_strobe(k, plan.thresh), plan.reg_at_strobe(k, plan.avg))
            for k in range(len(plan.regions))]
    dut._log.info("threshold and M sampled per region: %s", used)
    assert len(set(used)) >= 5
    assert compare(dut._log, got, want) == 0
    # sampling at the correlation start would give other estimates here
    late = expected(plan, at_start=True)
    differ = sum(g.key() != w.key() for g, w in zip(want, late))
    dut._log.info("%d of %d estimates differ with sampling at the correlation start",
                  differ, len(want))
    assert differ >= 2


# -----------------------------------------------------------------------------
# L changes at M 16
# -----------------------------------------------------------------------------
@cocotb.test()
async def l_change_m16(dut):
    """L 256 -> 64 -> 256 at M 16: history emptied, estimates follow the new L."""
    num_ant, log2_nmax = build(dut)
    rng = np.random.default_rng(13)
    syms = [(1024, 256)] * 20 + [(1024, 64)] * 20 + [(1024, 256)] * 20
    ch = stim.paths([0, 20], [0, -3])
    st = stim.build_stream(rng, syms, 1, ch, 25)
    plan = stim.Plan(st, t0=3, num_ant=num_ant, log2_nmax=log2_nmax)
    plan.ant_en[:] = 1
    plan.avg[:] = 16
    plan.thresh[:] = 55000
    track(plan, 16)
    got = await play(dut, plan)
    want = expected(plan)
    assert compare(dut._log, got, want) == 0
    wrong = 0
    for k, e in enumerate(want):
        l = syms[k][1]
        # the ISI end is only checked once four symbols of the new L are averaged
        settled = k % 20 >= 3
        if e.end != l or e.noisi or (settled and not 16 <= e.isi <= 40):
            wrong += 1
            dut._log.error("symbol %d L %d: isi %d end %d noisi %d", k, l, e.isi, e.end, e.noisi)
    assert wrong == 0


# -----------------------------------------------------------------------------
# Reset and loss of lock in mid-region
# -----------------------------------------------------------------------------
@cocotb.test()
async def reset_and_lock_loss(dut):
    """Reset during a correlation, loss of lock during another, CFO sign."""
    num_ant, log2_nmax = build(dut)
    rng = np.random.default_rng(17)
    st = stim.build_stream(rng, [(512, 64)] * 14, num_ant, stim.paths([0, 9], [0, -4]), 25,
                           cfo=0.12)
    plan = stim.Plan(st, t0=0xFFFF_FFF0, num_ant=num_ant, log2_nmax=log2_nmax)
    plan.act_n[:] = 1
    plan.avg[:] = 2
    track(plan, 8)
    # reset inside the correlation of region 4, lock lost inside region 9
    cut = st.prefix[4] + 512 + 20
    plan.rst_n[cut:cut + 3] = 0
    lost = st.prefix[9] + 512 + 30
    plan.lock[lost:lost + 40] = 0
    got = await play(dut, plan)
    # the reset and the loss of lock also drop the region queued behind the cut one
    want = expected(plan, skip={4, 5, 9, 10}, empty_before={6, 11})
    assert compare(dut._log, got, want) == 0
    for e in want:
        if e.cfo_ok:
            cfo = model.wrap(e.cfo_inc, 32) * 512 / 2 ** 32
            assert abs(cfo - 0.12) < 0.02, f"CFO estimate {cfo}"


# -----------------------------------------------------------------------------
# CFO estimate at a loss of signal
# -----------------------------------------------------------------------------
@cocotb.test()
async def cfo_at_signal_loss(dut):
    """Transmitter stops inside a region: no valid CFO estimate from a region
    whose own subblocks are silent, while the average still passes."""
    num_ant, log2_nmax = build(dut)
    rng = np.random.default_rng(19)
    syms = [(512, 64)] * 10
    # 24 samples into the prefix of symbol 7, after the default lead of 256
    silent_from = 256 + 7 * (512 + 64) + 24
    st = stim.build_stream(rng, syms, num_ant, stim.paths([0, 9], [0, -4]), 25,
                           cfo=0.12, silent_from=silent_from)
    plan = stim.Plan(st, t0=0x0000_F000, num_ant=num_ant, log2_nmax=log2_nmax)
    plan.act_n[:] = 1
    plan.avg[:] = 4
    track(plan, 8)
    got = await play(dut, plan)
    want = expected(plan)
    assert compare(dut._log, got, want) == 0

    held = 0
    for k, e in enumerate(want):
        dut._log.info("symbol %d noisi %d cfo_ok %d energy %s", k, e.noisi, e.cfo_ok, e.energy)
        if k < 7:
            assert e.cfo_ok, f"symbol {k} before the loss gives no CFO estimate"
        else:
            assert not e.cfo_ok, f"symbol {k} after the loss gives a CFO estimate"
            # the average still passes and the silent subblocks still sum to noise
            held += int(not e.noisi and e.cfo_sum != (0, 0))
    assert held >= 1


# -----------------------------------------------------------------------------
# Relative threshold test
# -----------------------------------------------------------------------------
def floored(e):
    return e.ref is not None and model.below_floor(e.ref)


def plateau(snr_db):
    """Reference of an ISI-free correlation at snr_db, (SNR/(1 + SNR))^2."""
    g = 10 ** (snr_db / 10)
    return model.leading_one(int((g / (1 + g)) ** 2 * 2 ** 30)), model.leading_one(1 << 30)


def measured(rng, channel, snr_db, n, l, count=1):
    """References that acquisition measures on preambles through the channel."""
    refs = stim.preamble_references(rng, channel, snr_db, n, l, count)
    assert all(r is not None for r in refs)
    return refs


@cocotb.test()
async def relative_first_region(dut):
    """Mode 1 from lock on. The reference of the preamble found in search,
    strobed before lock, serves the first region after lock. Without any
    reference every region takes the absolute test."""
    num_ant, log2_nmax = build(dut)
    rng = np.random.default_rng(61)
    ch = stim.exponential(rng)
    st = stim.build_stream(rng, [(512, 128)] * 8, num_ant, ch, 20)
    plan = stim.Plan(st, t0=0xFFFF_FE00, num_ant=num_ant, log2_nmax=log2_nmax)
    plan.act_n[:] = 1
    plan.avg[:] = 2
    plan.mode[:] = 1
    plan.thresh[:] = T2_DEFAULT
    track(plan, 16, first=True, widen=32)
    ref = measured(np.random.default_rng(62), ch, 20, 512, 128)[0]
    plan.reference(plan.issue_frames[0] - 40, ref)
    assert not plan.lock[plan.issue_frames[0] - 40]
    got = await play(dut, plan)
    want = expected(plan)
    assert compare(dut._log, got, want) == 0
    assert all(e.ref == ref for e in want)

    plan.mode[:] = 0
    absolute = expected(plan)
    dut._log.info("first region relative %s, absolute %s", want[0].key(), absolute[0].key())
    assert any(w.key() != a.key() for w, a in zip(want, absolute))

    # no reference at all: every region as in mode 0
    plan.mode[:] = 1
    plan.references.clear()
    got = await play(dut, plan)
    want = expected(plan)
    assert compare(dut._log, got, want) == 0
    # the same positions pass; the ISI end follows the rule of mode 1
    assert [e.key()[:3] + e.key()[4:] for e in want] == \
        [e.key()[:3] + e.key()[4:] for e in absolute]


@cocotb.test()
async def relative_rewrite_tracking(dut):
    """SBC_MODE and SBC_THRESH rewritten while tracking, between a region's
    strobe and its correlation start and inside a correlation, and a new
    reference from a preamble check: each region uses the mode and level of
    its strobe and the reference strobed before its correlation."""
    num_ant, log2_nmax = build(dut)
    rng = np.random.default_rng(63)
    ch = stim.exponential(rng)
    st = stim.build_stream(rng, [(512, 128)] * 16, num_ant, ch, 12)
    plan = stim.Plan(st, t0=0x7FFF_FF00, num_ant=num_ant, log2_nmax=log2_nmax)
    plan.act_n[:] = 1
    plan.avg[:] = 3
    plan.mode[:] = 1
    plan.thresh[:] = T2_DEFAULT
    track(plan, 16)
    refs = measured(np.random.default_rng(64), ch, 12, 512, 128, 2)
    plan.reference(plan.issue_frames[0] - 40, refs[0])
    plan.reference_after(7, refs[1])
    # (region, groups after its strobe, mode, level)
    writes = [(2, 20, 0, 58982), (4, 100, 1, 60000), (6, 300, 1, 52000),
              (8, 40, 0, 49152), (10, 700, 1, 64000), (12, 30, 1, T2_DEFAULT)]
    for k, after, mode, thresh in writes:
        g = plan.issue_frames[k] + after
        plan.mode[g:] = mode
        plan.thresh[g:] = thresh
    got = await play(dut, plan)
    want = expected(plan)
    used = [(plan.reg_at_strobe(k, plan.mode), plan.reg_at_strobe(k, plan.thresh))
            for k in range(len(plan.regions))]
    dut._log.info("mode and level sampled per region: %s", used)
    assert len(set(used)) >= 6
    assert want[7].ref == refs[0] and want[8].ref == refs[1]
    assert compare(dut._log, got, want) == 0
    late = expected(plan, at_start=True)
    differ = sum(g.key() != w.key() for g, w in zip(want, late))
    dut._log.info("%d of %d estimates differ with sampling at the correlation start",
                  differ, len(want))
    assert differ >= 2


async def tap_bus_watch(dut, strobes, slot0):
    """Cycles of the reference strobes and of slot 0 of every group on the tap bus."""
    cycle = 0
    while True:
        await RisingEdge(dut.clk)
        cycle += 1
        if dut.acq_ref_valid.value == 1:
            strobes.append(cycle)
        if dut.sbc_tap_valid.value == 1 and int(dut.sbc_tap_slot.value) == 0:
            slot0[int(dut.sbc_tap_time.value)] = cycle


@cocotb.test()
async def relative_reference_at_start(dut):
    """New plateau references strobed one cycle before, in and one cycle after
    the tap-bus cycle of slot 0 of group s + N: the region takes the reference
    in the first two cases and the next region in the third."""
    num_ant, log2_nmax = build(dut)
    rng = np.random.default_rng(81)
    ch = stim.exponential(rng)
    st = stim.build_stream(rng, [(512, 128)] * 14, num_ant, ch, 15)
    held = measured(np.random.default_rng(82), ch, 15, 512, 128)[0]

    def strobed(cases):
        plan = stim.Plan(st, t0=0xFFFF_FC00, num_ant=num_ant, log2_nmax=log2_nmax)
        plan.act_n[:] = 1
        plan.avg[:] = 2
        plan.mode[:] = 1
        plan.thresh[:] = T2_DEFAULT
        track(plan, 16)
        plan.reference(plan.issue_frames[0] - 40, held)
        for k, cycles, ref in cases:
            plan.reference_after(k - 1, held)
            plan.reference_at_start(plan.regions[k], ref, cycles)
        return plan

    # region, strobe cycle from its correlation start, new reference
    # A reference from a weaker preamble lets more positions pass, and one
    # from a cleaner preamble fewer.
    cases = [(2, -1, plateau(5)), (4, 0, plateau(5)), (6, 1, plateau(5)),
             (8, -1, plateau(30)), (10, 0, plateau(30)), (12, 1, plateau(30))]
    plan = strobed(cases)
    strobes, slot0 = [], {}
    watch = cocotb.start_soon(tap_bus_watch(dut, strobes, slot0))
    got = await play(dut, plan)
    watch.cancel()
    want = expected(plan)
    assert compare(dut._log, got, want) == 0

    # strobe cycles against the tap bus of the unit
    for k, cycles, ref in cases:
        rgn = plan.regions[k]
        start = slot0[(rgn.start + rgn.n) % stim.TIME_MOD]
        near = [c - start for c in strobes if abs(c - start) <= 4]
        assert near == [cycles], f"region {k}: strobes at {near} from the start"

    # every strobe moved to the other side of the start must change its region
    other = expected(strobed([(k, 1 if cycles <= 0 else 0, ref) for k, cycles, ref in cases]))
    for k, cycles, ref in cases:
        dut._log.info("region %d, strobe %+d cycles from the start: unit %s, model %s, "
                      "other side %s", k, cycles, got[k]["key"], want[k].key(), other[k].key())
        assert (want[k].ref == ref) == (cycles <= 0)
        assert want[k + 1].ref == ref
        assert other[k].key() != want[k].key()


@cocotb.test()
async def relative_signal_loss_and_lock_loss(dut):
    """The transmitter falls silent for three symbols and resumes, a preamble
    check gives a reference below the floor and a later one a good reference,
    then lock is lost and regained. The silent regions have no position above
    the level, a reference below the floor gives NOISI, and the loss of lock
    empties the reference, so the regions after it take the absolute test
    until the next reference."""
    num_ant, log2_nmax = build(dut)
    rng = np.random.default_rng(65)
    syms = [(512, 64)] * 20
    silent = (256 + 4 * 576 + 20, 256 + 7 * 576 + 20)
    ch = stim.paths([0, 9], [0, -4])
    st = stim.build_stream(rng, syms, num_ant, ch, 25, silent_from=silent[0],
                           silent_to=silent[1])
    plan = stim.Plan(st, t0=0x0000_F000, num_ant=num_ant, log2_nmax=log2_nmax)
    plan.act_n[:] = 1
    plan.avg[:] = 1
    plan.mode[:] = 1
    plan.thresh[:] = T2_DEFAULT
    track(plan, 16)
    good = measured(np.random.default_rng(66), ch, 25, 512, 64)[0]
    low = (model.leading_one(0x3FFF), model.leading_one(0x10000))
    plan.reference(plan.issue_frames[0] - 40, good)
    plan.reference_after(8, low)
    plan.reference_after(10, good)
    lost = st.prefix[13] + 512 + 30
    plan.lock[lost:lost + 40] = 0
    plan.reference_after(16, good)
    got = await play(dut, plan)
    want = expected(plan, skip={13, 14}, empty_before={15})
    assert compare(dut._log, got, want) == 0

    for e in want:
        dut._log.info("seq %d noisi %d isi %d floor %d reference %s", e.seq, e.noisi, e.isi,
                      floored(e), e.ref)
    by_seq = {e.seq: e for e in want}
    # silent symbols against the reference of the preamble: nothing above the level
    assert all(by_seq[s].noisi and by_seq[s].ref == good for s in (4, 5, 6))
    assert not by_seq[8].noisi
    # reference below the floor
    assert by_seq[9].noisi and by_seq[10].noisi and floored(by_seq[10])
    assert not by_seq[11].noisi and not by_seq[12].noisi
    # loss of lock: the reference is emptied until the next one
    assert by_seq[15].ref is None and by_seq[16].ref is None and by_seq[17].ref == good
    assert not by_seq[17].noisi


@cocotb.test()
async def relative_n_and_b_change(dut):
    """N 512 -> 256 and then B 16 -> 8 while tracking in mode 1: the history is
    emptied at each change and the reference is kept."""
    num_ant, log2_nmax = build(dut)
    rng = np.random.default_rng(67)
    syms = [(512, 128)] * 6 + [(256, 64)] * 8
    ch = stim.paths([0, 12, 30], [0, -3, -8])
    st = stim.build_stream(rng, syms, num_ant, ch, 18)
    plan = stim.Plan(st, t0=0xFFFF_F800, num_ant=num_ant, log2_nmax=log2_nmax)
    plan.act_n[:] = 1
    plan.avg[:] = 4
    plan.mode[:] = 1
    plan.thresh[:] = T2_DEFAULT
    for s in range(len(syms)):
        plan.region(s, 16 if s < 10 else 8, seq=s)
    plan.lock[plan.issue_frames[0] - 8:] = 1
    ref = measured(np.random.default_rng(68), ch, 18, 512, 128)[0]
    plan.reference(plan.issue_frames[0] - 40, ref)
    got = await play(dut, plan)
    want = expected(plan)
    assert compare(dut._log, got, want) == 0
    for e in want:
        dut._log.info("seq %d isi %d end %d noisi %d", e.seq, e.isi, e.end, e.noisi)
    assert all(e.ref == ref for e in want)
    assert not any(e.noisi for e in want)


@cocotb.test()
async def relative_m1_m16(dut):
    """Mode 1 with M 1 and then M 16 on an exponential channel."""
    num_ant, log2_nmax = build(dut)
    rng = np.random.default_rng(69)
    nsym = 30
    ch = stim.exponential(rng, max_delay=40)
    st = stim.build_stream(rng, [(256, 64)] * nsym, num_ant, ch, 15)
    plan = stim.Plan(st, t0=100, num_ant=num_ant, log2_nmax=log2_nmax)
    plan.act_n[:] = 0
    plan.avg[:] = 1
    plan.mode[:] = 1
    plan.thresh[:] = T2_DEFAULT
    track(plan, 8)
    plan.reference(plan.issue_frames[0] - 40, measured(np.random.default_rng(70), ch, 15,
                                                       256, 64)[0])
    plan.avg[plan.issue_frames[10] + 5:] = 16
    got = await play(dut, plan)
    want = expected(plan)
    assert compare(dut._log, got, want) == 0
    used = {plan.reg_at_strobe(k, plan.avg) for k in range(nsym)}
    assert used == {1, 16}
    assert sum(e.noisi for e in want) <= 3


@cocotb.test()
async def relative_isi_over_prefix(dut):
    """Mode 1 at the default programming, N 1,024, L 64, paths at 0 and 96
    (-6 dB), 30 dB: no subblock is free of ISI, and the preamble reference
    does not see that ISI, so every region gives NOISI with L."""
    num_ant, log2_nmax = build(dut)
    rng = np.random.default_rng(75)
    ch = stim.paths([0, 96], [0, -6])
    st = stim.build_stream(rng, [(1024, 64)] * 8, 1, ch, 30)
    plan = stim.Plan(st, t0=0x8000_0000, num_ant=num_ant, log2_nmax=log2_nmax)
    plan.ant_en[:] = 1
    plan.avg[:] = 4
    default_programming(dut, plan)
    track(plan, 16)
    plan.reference(plan.issue_frames[0] - 40, measured(np.random.default_rng(76), ch, 30,
                                                       1024, 64)[0])
    got = await play(dut, plan)
    want = expected(plan)
    assert compare(dut._log, got, want) == 0
    assert all(e.noisi and e.isi == e.end == 64 and not floored(e) for e in want)


@cocotb.test()
async def relative_exponent_extremes(dut):
    """Mode 1 with a new reference and level for every region: reference
    exponents across the ranges of acquisition (numerator -15 to 21,
    denominator -15 to 18), ratios from below the floor to above 1, levels
    from 0 to 65,535, and symbol powers from 2^3 to 2^14 rms, so that the
    exact comparison is exercised at large exponent differences."""
    num_ant, log2_nmax = build(dut)
    rng = np.random.default_rng(77)
    nsym = 24
    st = stim.build_stream(rng, [(256, 32)] * nsym, num_ant, stim.paths([0, 5], [0, -6]), 25)
    scale = 2.0 ** rng.uniform(-8, 3, nsym)
    for k, p in enumerate(st.prefix):
        seg = slice(p - 24, p + 288 + 24)
        st.i[seg] = np.clip(np.rint(st.i[seg] * scale[k]), -32768, 32767)
        st.q[seg] = np.clip(np.rint(st.q[seg] * scale[k]), -32768, 32767)
    plan = stim.Plan(st, t0=0xFFFF_FF00, num_ant=num_ant, log2_nmax=log2_nmax)
    plan.act_n[:] = 0
    plan.avg[:] = 1
    plan.mode[:] = 1
    track(plan, 8)
    levels = [0, 65535, 1, 61604, 32768, 49152, 64000, 58982]
    used = []
    for k in range(nsym):
        ratio = [0.2, 0.3, 0.9, 1.0, 1.5, 3.0, 0.6, 0.99][k % 8]
        x_den = int(rng.integers(-15, 19))
        m_den = int(rng.integers(1 << 15, 1 << 16))
        value = ratio * m_den * 2.0 ** x_den
        x_num = int(np.floor(np.log2(value))) - 15
        x_num = min(max(x_num, -15), 21)
        m_num = min(max(int(value / 2.0 ** x_num), 1 << 15), (1 << 16) - 1)
        ref = ((m_num, x_num), (m_den, x_den))
        if k == 0:
            plan.reference(plan.issue_frames[0] - 40, ref)
        else:
            plan.reference_after(k - 1, ref)
        plan.thresh[plan.issue_frames[k]:] = levels[(k * 3) % 8]
        used.append((ref, levels[(k * 3) % 8]))
    got = await play(dut, plan)
    want = expected(plan)
    assert compare(dut._log, got, want) == 0
    dut._log.info("references and levels: %s", used)
    dut._log.info("NOISI %d of %d, floored %d", sum(e.noisi for e in want), nsym,
                  sum(floored(e) for e in want))
    assert any(floored(e) for e in want) and not all(e.noisi for e in want)


@cocotb.test()
async def relative_run_end_at_l_equal_b(dut):
    """Mode 1 at N 256, L 8, B 8 on a flat channel at 30 dB. The first body
    subblock of every symbol is overwritten with the next prefix, so the
    position two after the confirmed one passes as well. It lies beyond
    L - B/2 and must not set the prefix end, while mode 0 takes it."""
    num_ant, log2_nmax = build(dut)
    rng = np.random.default_rng(79)
    nsym = 10
    st = stim.build_stream(rng, [(256, 8)] * nsym, num_ant, stim.paths([0], [0]), 30)
    for p in st.prefix:
        st.i[p + 8:p + 16] = st.i[p + 264:p + 272]
        st.q[p + 8:p + 16] = st.q[p + 264:p + 272]
    plan = stim.Plan(st, t0=0x0000_1000, num_ant=num_ant, log2_nmax=log2_nmax)
    plan.act_n[:] = 0
    plan.avg[:] = 2
    plan.mode[:] = 1
    plan.thresh[:] = T2_DEFAULT
    track(plan, 8)
    plan.reference(plan.issue_frames[0] - 40, plateau(30))
    got = await play(dut, plan)
    want = expected(plan)
    assert compare(dut._log, got, want) == 0

    # the rule is exercised in every region
    for e in want:
        k = model.confirmed_crossing(e.sums, T2_DEFAULT, e.ref)
        assert k + 2 < len(e.sums) and e.offsets[k] == 0
        assert model.passes(e.sums[k + 2], T2_DEFAULT, e.ref)
        assert e.end == e.offsets[k + 1] + 8 and e.isi <= e.end - 8
    plan.mode[:] = 0
    absolute = expected(plan)
    assert all(a.end == 16 for a in absolute)


async def worked_case_at(dut, snr_db, seed):
    num_ant, log2_nmax = build(dut)
    rng = np.random.default_rng(seed)
    ch = stim.paths([0, 64, 128], [0, -3, -3])
    st = stim.build_stream(rng, [(1024, 256)] * 10, 1, ch, snr_db)
    plan = stim.Plan(st, t0=1000, num_ant=num_ant, log2_nmax=log2_nmax)
    plan.ant_en[:] = 1
    plan.avg[:] = 4
    default_programming(dut, plan)
    track(plan, 16)
    plan.reference(plan.issue_frames[0] - 40, measured(np.random.default_rng(seed + 1), ch,
                                                       snr_db, 1024, 256)[0])
    got = await play(dut, plan)
    want = expected(plan)
    assert compare(dut._log, got, want) == 0
    spreads = [model.delay_spread(e.isi, e.end, 256) for e in want]
    dut._log.info("FIGURE worked case at %d dB, default programming: delay spread %s",
                  snr_db, spreads)
    # the four-symbol average is full from the fourth symbol on
    wrong = [d for e, d in zip(want[3:], spreads[3:]) if e.noisi or not 128 <= d < 144]
    assert not wrong, f"worked case at {snr_db} dB: {len(wrong)} estimates off eight subblocks"


@cocotb.test()
async def worked_case_default_15db(dut):
    """Worked case of the reference paper at 15 dB, default programming:
    ISI region of eight subblocks from the fourth symbol on."""
    await worked_case_at(dut, 15, 71)


@cocotb.test()
async def worked_case_default_30db(dut):
    """Worked case of the reference paper at 30 dB, default programming."""
    await worked_case_at(dut, 30, 73)


# -----------------------------------------------------------------------------
# Targets of the correlator testbench
# -----------------------------------------------------------------------------
TARGET_SEED = 2024
FRAME = 17
FURTHER_SEEDS = range(1, 9)
# about 0.5 s of simulation per symbol, so the further realizations run shorter
FURTHER_SYMBOLS = 64


async def target_run(dut, seed, nsym=256):
    """One target run on the channel realization of seed; returns its figures."""
    num_ant, log2_nmax = build(dut)
    rng = np.random.default_rng(seed)
    ch = stim.exponential(rng)
    d_ref = ch.residual_delay(LEVEL_DB)
    n, l, b = 1024, 256, 16
    st = stim.build_stream(rng, [(n, l)] * nsym, 1, ch, 15.0)
    plan = stim.Plan(st, t0=0x1234_5678, num_ant=num_ant, log2_nmax=log2_nmax)
    plan.ant_en[:] = 1
    plan.avg[:] = 4
    default_programming(dut, plan)
    track(plan, b)
    # a preamble before every FRAME symbols, found in search and then checked,
    # gives the plateau reference, with noise of its own
    refs = measured(np.random.default_rng([seed, 1]), ch, 15.0, n, l, -(-nsym // FRAME))
    plan.reference(plan.issue_frames[0] - 40, refs[0])
    for k in range(1, len(refs)):
        plan.reference_after(k * FRAME - 1, refs[k])
    got = await play(dut, plan)
    want = expected(plan)
    assert compare(dut._log, got, want) == 0

    # window rule: backoff 8, hysteresis 2, one-sample moves, estimates act at s+2
    backoff, hyst = 8, 2
    offset = [0] * (nsym + 2)
    inside = 0
    for s in range(nsym):
        if s >= 2:
            e = got[s - 2]["key"]
            isi, end, noisi = e[3] - offset[s - 1], e[4] - offset[s - 1], e[5]
            step = 0
            if not noisi and l - backoff < isi:
                step = 1
            elif not noisi and end - l > hyst:
                step = 1
            elif not noisi and end - l < -hyst:
                step = -1
            offset[s] = offset[s - 1] + step
        w = offset[s] + l - backoff
        inside += int(d_ref <= w <= l)
    window_pct = 100.0 * inside / nsym

    spreads = np.array([model.delay_spread(g["key"][3], g["key"][4], l) for g in got])
    counted = spreads[3:]
    in_range = np.sum((counted >= d_ref) & (counted <= d_ref + b))
    spread_pct = 100.0 * in_range / counted.size
    values, counts = np.unique(counted, return_counts=True)
    dut._log.info("FIGURE seed %d channel: reference delay spread %d (%.0f dB), "
                  "largest path delay %d", seed, d_ref, LEVEL_DB, ch.max_delay)
    dut._log.info("FIGURE seed %d delay-spread estimates after 4-symbol averaging: %s",
                  seed, dict(zip(values.tolist(), counts.tolist())))
    dut._log.info("FIGURE seed %d window in the ISI-free region: %.1f %% of %d symbols "
                  "(target 99 %%)", seed, window_pct, nsym)
    dut._log.info("FIGURE seed %d estimate in [D_ref, D_ref + B] = [%d, %d]: %.1f %% of %d "
                  "symbols (target 95 %%)", seed, d_ref, d_ref + b, spread_pct, counted.size)
    dut._log.info("FIGURE seed %d estimate against the largest path delay %d: mean %.1f, "
                  "%.1f %% within [%d, %d]", seed, ch.max_delay, counted.mean(),
                  100.0 * np.mean((counted >= ch.max_delay) & (counted <= ch.max_delay + b)),
                  ch.max_delay, ch.max_delay + b)
    return window_pct, spread_pct


@cocotb.test()
async def target_figures(dut):
    """Window and delay-spread figures on the exponential channel at 15 dB."""
    window_pct, spread_pct = await target_run(dut, TARGET_SEED)
    assert window_pct >= 99.0, "window target missed"
    assert spread_pct >= 95.0, "delay-spread target missed"


@cocotb.test()
async def target_figures_realizations(dut):
    """The figures of the target run on eight further channel realizations,
    printed and compared with the model, not held against the targets."""
    further = []
    for seed in FURTHER_SEEDS:
        further.append((seed, *await target_run(dut, seed, FURTHER_SYMBOLS)))
    dut._log.info("FIGURE delay spread in range, %d symbols per seed: %s", FURTHER_SYMBOLS,
                  ", ".join(f"{s}: {p:.1f} %" for s, _, p in further))


# -----------------------------------------------------------------------------
# Antenna shift vector
# -----------------------------------------------------------------------------
@cocotb.test()
async def antenna_shift_vector(dut):
    """The shift vector strobed with the reference weights every term of an
    antenna by a rounded 2^-u, and 15 leaves the antenna out: estimates as
    the model's, a left-out noisy antenna gives the estimates of the strong
    antenna alone, a new vector keeps the history, and a far antenna at
    2^-10 carries the estimates when the strong one falls silent."""
    num_ant, log2_nmax = build(dut)
    rng = np.random.default_rng(4211)
    st = stim.build_stream(rng, [(256, 32)] * 16, num_ant, None, 24)
    # antenna 1 with 20 dB more noise
    sigma = stim.RMS * np.sqrt(10 ** (-4 / 10) / 2)
    for part in (st.i, st.q):
        part[:, 1] = np.clip(part[:, 1] + np.rint(sigma * rng.normal(size=part.shape[0])),
                             -stim.SAMPLE_MAX - 1, stim.SAMPLE_MAX)
    ref = plateau(24)

    def planned(vectors):
        plan = stim.Plan(st, t0=0xFFFF_FF00, num_ant=num_ant, log2_nmax=log2_nmax)
        plan.act_n[:] = 0
        plan.avg[:] = 4
        plan.mode[:] = 1
        plan.thresh[:] = T2_DEFAULT
        track(plan, 8)
        plan.reference(plan.issue_frames[0] - 40, ref, shifts=vectors[0])
        for k, vec in vectors[1:]:
            plan.reference_after(k - 1, ref)
            plan.reference_shifts[plan.references[-1][0]] = vec
        return plan

    rest = [0] * (num_ant - 2)
    left = [0, 15] + rest
    cases = [("left out", [left]),
             ("rounded shifts", [[0, 3] + [2] * (num_ant - 2)]),
             ("vector changes", [[0, 0] + rest, (5, [0, 2] + rest), (10, left)])]
    results = {}
    for name, vectors in cases:
        plan = planned(vectors)
        got = await play(dut, plan)
        want = expected(plan)
        assert compare(dut._log, got, want) == 0, name
        results[name] = want
        dut._log.info("%s: %s", name, [e.key()[2:] for e in want[:6]])

    # left out equals the strong antenna alone
    plan = planned([[0] * num_ant])
    plan.ant_en[:] = 1 | (((1 << num_ant) - 1) & ~3)
    alone = expected(plan, ant_en=1 | (((1 << num_ant) - 1) & ~3))
    got = await play(dut, plan)
    assert compare(dut._log, got, alone) == 0
    assert [e.key() for e in results["left out"]] == [e.key() for e in alone]
    # a vector that differs from the release sums changes some estimate
    release = expected(planned([[0] * num_ant]))
    assert any(a.key() != b.key() for a, b in zip(results["rounded shifts"], release))


@cocotb.test()
async def antenna_far_after_fade(dut):
    """The strong antenna falls silent in the middle of a run: with the
    second antenna far (u 10) its terms carry the positions and the CFO
    estimates on, where with it left out (u 15) every later region has no
    position above the threshold."""
    num_ant, log2_nmax = build(dut)
    rng = np.random.default_rng(4231)
    nsym = 16
    st = stim.build_stream(rng, [(256, 32)] * nsym, num_ant, None, 30)
    sigma = stim.RMS * np.sqrt(10 ** (-15 / 10) / 2)
    for part in (st.i, st.q):
        part[:, 1:] = np.clip(part[:, 1:] + np.rint(sigma * rng.normal(size=part[:, 1:].shape)),
                              -stim.SAMPLE_MAX - 1, stim.SAMPLE_MAX)
    fade = st.prefix[8] - 64
    st.i[fade:, 0] = 0
    st.q[fade:, 0] = 0
    ref = plateau(30)
    after = {}
    for far in (10, 15):
        plan = stim.Plan(st, t0=0x0000_1000, num_ant=num_ant, log2_nmax=log2_nmax)
        plan.act_n[:] = 0
        plan.avg[:] = 1
        plan.mode[:] = 1
        plan.thresh[:] = T2_DEFAULT
        track(plan, 8)
        plan.reference(plan.issue_frames[0] - 40, ref, shifts=[0] + [far] * (num_ant - 1))
        got = await play(dut, plan)
        want = expected(plan)
        assert compare(dut._log, got, want) == 0, f"u {far}"
        after[far] = [e for e in want[9:]]
        dut._log.info("u %d after the fade: %s", far, [e.key()[2:] for e in after[far]])
    assert all(e.noisi and not e.cfo_ok for e in after[15])
    assert sum(not e.noisi and e.cfo_ok for e in after[10]) >= len(after[10]) - 1
