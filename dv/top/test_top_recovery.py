# =============================================================================
# test_top_recovery.py : top-level tests of restarts, resets and lock changes
# =============================================================================

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from vzmodel.tx import Config

import scenario
from scenario import Report, decode_report
from test_top import (DC_SHIFT_STRICT, check_after_reset, check_stats,
                      finish_and_collect, frames_end, hold_to_float, reset_stimulus,
                      setup, split_runs, start, wait_mid_packet)
from vztop import HDL, Harness, decode_sb_user, field_of, split_symbols

ENABLE = 1 << HDL["RF_CTRL_RX_ENABLE_LSB"]
SOFT_RESET = 1 << HDL["RF_CTRL_SOFT_RESET_LSB"]
FLAG_ABORT = 1 << HDL["FLAG_ABORT"]

# Coarse CFO error bound of the acquisition on a noiseless channel, in
# subcarriers, with the taps behind the input stage's search gear
CFO_SEARCH_GEAR = {256: 0.0024, 512: 0.0012, 1024: 0.0009, 4096: 0.00016}


# -----------------------------------------------------------------------------
# Common steps
# -----------------------------------------------------------------------------


def subcarriers(increment, n):
    return scenario.signed(increment, 32) * n / 2.0 ** 32


def all_antennas(harness):
    return list(range(harness.num_ant)), (1 << harness.num_ant) - 1


async def start_play(harness, stimulus):
    cycles = scenario.player_files(stimulus)
    harness.new_epoch()
    harness.dut.capture_windows.value = 1
    await harness.play(cycles)


async def until_position(harness, position):
    """Returns at the falling edge of the cycle that presents player word position."""
    dut = harness.dut
    while True:
        await FallingEdge(dut.clk)
        left = position - int(dut.player_position.value)
        if left <= 0:
            return
        if left > 48:
            await ClockCycles(dut.clk, left - 32)


def preamble_position(stimulus, frame):
    """Player word of the first sample of a frame's preamble."""
    sym = next(s for s in stimulus.symbols if s.frame == frame and s.index == 0)
    return 4 * int(stimulus.strobes.frames[stimulus.lead + sym.start])


async def wait_lock(harness, limit, step=32):
    """Player group at the first STATUS read that shows LOCK, or None."""
    dut = harness.dut
    for _ in range(0, limit, step):
        status = await harness.read("STATUS")
        if Harness.field(status, "STATUS", "LOCK"):
            return int(dut.player_position.value) // 4
        await ClockCycles(dut.clk, step)
    return None


async def end_of_frames(harness, stimulus):
    dut = harness.dut
    end = frames_end(stimulus)
    while int(dut.player_position.value) < end and int(dut.player_busy.value):
        await ClockCycles(dut.clk, 1024)
    stats = {e: await harness.statistic(e)
             for e in ("OVF", "OB_DROP", "LOCK_ACQ", "LOCK_LOST", "FRAME_SKIP", "RP_DROP",
                       "PRE_MISS", "SYM_OUT", "CFG_LATE", "CFG_ILLEGAL")}
    stats["STATUS"] = await harness.read("STATUS")
    return stats


def check_report_seqs(report, beats, label=""):
    """Every issued symbol reported once, in seq order, with no gap."""
    packets, _ = split_symbols(beats)
    seqs = [scenario.decode_report(p.beats)["seq"] for p in packets
            if len(p.beats) == 3 and not any(b.user & 1 for b in p.beats)]
    steps = [(a, b) for a, b in zip(seqs, seqs[1:]) if ((b - a) & 0xFFFF) != 1]
    report.check(not steps, f"{label}report seqs not consecutive at {steps[:3]}")
    return seqs


# -----------------------------------------------------------------------------
# Withdrawn soft reset
# -----------------------------------------------------------------------------


async def wait_report_open(harness, limit):
    """Returns at a falling edge once the first beat of a report has been taken."""
    dut = harness.dut
    for _ in range(limit):
        await FallingEdge(dut.clk)
        if int(dut.rp_count.value) % 3 == 1:
            return True
    return False


async def wait_lock_lost(harness, limit, step=256):
    dut = harness.dut
    for _ in range(0, limit, step):
        if not Harness.field(await harness.read("STATUS"), "STATUS", "LOCK"):
            return True
        await ClockCycles(dut.clk, step)
    return False


def later(seq, other):
    return 0 < ((seq - other) & 0xFFFF) < 0x8000


async def taken_beat(harness, limit):
    """(seq, last) of the next soft-bit beat taken, or None."""
    dut = harness.dut
    for _ in range(limit):
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(dut.sb_tvalid.value) and int(dut.sb_tready.value):
            user = decode_sb_user(int(dut.sb_tuser.value))
            return user["seq"], int(dut.sb_tlast.value)
    return None


async def stall_inside(harness, seq, limit):
    """Holds soft-bit TREADY low once two beats of symbol seq have been taken."""
    dut = harness.dut
    beats = 0
    for _ in range(limit):
        taken = await taken_beat(harness, limit)
        if taken is None or later(taken[0], seq):
            return False
        beats = beats + 1 if taken == (seq, 0) else 0
        if beats >= 2:
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            dut.sb_ready_low.value = 1
            return True
    return False


async def stall_before(harness, seq, limit):
    """Holds soft-bit TREADY low from the TLAST of the symbol delivered before
    seq, so that the first beat of seq is presented and waits.

    The order of data symbols is not known before lock, so TREADY falls after
    every TLAST of an earlier symbol and rises again when the beat presented
    next belongs to another symbol.
    """
    dut = harness.dut
    for _ in range(limit):
        taken = await taken_beat(harness, limit)
        if taken is None:
            return False
        previous, last = taken
        if not later(seq, previous):
            return False
        if not last:
            continue
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.sb_ready_low.value = 1
        for _ in range(limit):
            await ReadOnly()
            if int(dut.sb_tvalid.value):
                break
            await FallingEdge(dut.clk)
        else:
            return False
        presented = decode_sb_user(int(dut.sb_tuser.value))["seq"]
        if presented == seq:
            return True
        if later(presented, seq):
            return False
        await FallingEdge(dut.clk)
        dut.sb_ready_low.value = 0
    return False


async def request_and_withdraw(harness, report):
    """CTRL = ENABLE | SOFT_RESET, then ENABLE five cycles later; returns the
    ACCESS cycle of the request."""
    dut = harness.dut
    (_, _, _, request), = await harness.apb_sequence([(HDL["RA_CTRL"], ENABLE | SOFT_RESET)])
    (_, _, _, withdraw), (status, _, _, _) = await harness.apb_sequence(
        [(HDL["RA_CTRL"], ENABLE), (HDL["RA_STATUS"], None)],
        start_when=lambda c: c == request + 4)
    report.check(withdraw == request + 5,
                 f"withdrawal {withdraw - request} cycles after the request")
    report.note(f"request in cycle {request}, player group "
                f"{int(dut.player_position.value) // 4}")
    report.check(Harness.field(status, "STATUS", "SRST_DONE") == 0,
                 "the receive path went into reset with a port stalled")
    return request


async def release_ports(harness):
    dut = harness.dut
    await ClockCycles(dut.clk, 200)
    await FallingEdge(dut.clk)
    dut.sb_ready_low.value = 0
    dut.rp_ready_low.value = 0


def check_locked_run(report, stats):
    report.note(f"statistics at the end of the frames: {stats}")
    report.check(stats["OVF"] == 0, f"{stats['OVF']} input overflows")
    report.check(stats["LOCK_ACQ"] == 1 and stats["LOCK_LOST"] == 0,
                 f"lock acquired {stats['LOCK_ACQ']} and lost {stats['LOCK_LOST']} times")
    report.check(stats["FRAME_SKIP"] == 1, f"{stats['FRAME_SKIP']} frames skipped")
    report.check(Harness.field(stats["STATUS"], "STATUS", "LOCK") == 1,
                 "the receiver is not locked at the end of the frames")


def report_packets(beats):
    """Whole reports decoded, and the seqs of reports closed by the abort beat."""
    packets, _ = split_symbols(beats)
    whole, cut = [], []
    for packet in packets:
        if any(b.user & 1 for b in packet.beats):
            if len(packet.beats) > 1:
                cut.append(field_of(packet.beats[0].data, 0, 16))
        elif len(packet.beats) == 3:
            whole.append((decode_report(packet.beats), packet.beats[0].cycle))
    return whole, cut


def missing_runs(order, present):
    """Runs of consecutive positions of order whose seq is not in present."""
    runs, current = [], []
    for position, seq in enumerate(order):
        if seq in present:
            if current:
                runs.append(current)
            current = []
        else:
            current.append(position)
    if current:
        runs.append(current)
    return runs


async def check_withdrawal(report, harness, stimulus, settings, request, symbol_len, cut_open):
    """Both streams after a withdrawn request, from the model of every window.

    Every data symbol comes out whole, or is the one symbol cut by the
    close-out beat, or is missing with the drop flag on the next one delivered
    and counted in OB_DROP. Every issued symbol's report comes out, or is the
    one report cut, or is counted in RP_DROP. A data symbol whose report was
    taken a symbol period or more before the request was held whole in the
    output buffer, because its last beat left the demapper by then, so it
    must come out.
    """
    windows, delivered, tail = await finish_and_collect(harness, stimulus, report)
    report.check(not tail.beats, f"{len(tail.beats)} beats after the last TLAST")
    ob_drop = await harness.statistic("OB_DROP")
    rp_drop = await harness.statistic("RP_DROP")
    sym_out = await harness.statistic("SYM_OUT")
    status = await harness.read("STATUS")
    report.check(Harness.field(status, "STATUS", "SRST_DONE") == 0, "SRST_DONE set")

    # Soft bits
    cut = [out.seq for out in delivered if any(u["abort"] for u in out.users)]
    whole = {out.seq: out for out in delivered if out.seq not in cut}
    report.check(len(cut) == 1 if cut_open else len(cut) <= 1,
                 f"{len(cut)} symbols closed with the abort flag, seqs {cut}")
    expected = scenario.compare_chain(report, windows, delivered, settings, complete=False)
    order = [e.seq for e in expected]
    runs = missing_runs(order, set(whole) | set(cut))
    missing = [order[p] for run in runs for p in run]
    report.note(f"{len(order)} data symbols windowed, cut {cut}, {len(whole)} whole out, "
                f"missing {missing}, OB_DROP {ob_drop}")
    report.check(len(missing) == ob_drop,
                 f"{len(missing)} data symbols neither delivered nor cut, first seqs "
                 f"{missing[:4]}, for OB_DROP {ob_drop}")
    unannounced = [order[run[0]] for run in runs if run[-1] + 1 >= len(order)]
    report.check(not unannounced,
                 f"symbols from seq {unannounced[:1]} missing at the end of the run, with no "
                 "later symbol to carry the drop flag")
    after_gap = {order[run[-1] + 1] for run in runs if run[-1] + 1 < len(order)}
    spurious = [seq for seq, out in whole.items()
                if out.users[0]["drop"] and seq not in after_gap]
    report.check(not spurious, f"drop flag without a missing symbol before seqs {spurious[:3]}")
    report.check(sym_out == len(whole), f"SYM_OUT {sym_out} for {len(whole)} whole symbols out")

    # Reports
    beats = harness.reports()
    scenario.check_reports(report, beats, windows, complete=False)
    reports, cut_reports = report_packets(beats)
    report.check(len(cut_reports) <= 1,
                 f"{len(cut_reports)} reports closed with the abort flag, seqs {cut_reports}")
    taken = {r["seq"]: cycle for r, cycle in reports}
    seqs = sorted(set(taken) | set(cut_reports) | {d["seq"] for d, _ in windows})
    lost = [s for s in range(seqs[0], seqs[-1] + 1)
            if s not in taken and s not in cut_reports] if seqs else []
    report.note(f"reports of seqs {seqs[:1]} to {seqs[-1:]}, cut {cut_reports}, missing "
                f"{lost}, RP_DROP {rp_drop}")
    report.check(len(lost) == rp_drop,
                 f"{len(lost)} reports neither delivered nor cut, first seqs {lost[:4]}, "
                 f"for RP_DROP {rp_drop}")

    # Symbols held whole at the request
    held = [seq for seq in order if seq in taken and seq not in cut
            and taken[seq] <= request - 4 * symbol_len]
    dropped = [seq for seq in held if seq not in whole]
    report.note(f"data symbols held or delivered at the request {held}")
    report.check(not dropped, f"{len(dropped)} of {len(held)} data symbols reported a symbol "
                              f"period before the request never delivered, seqs {dropped[:4]}")
    return windows, delivered


async def withdrawn_request(dut, stalled, after_loss=False):
    """A soft reset requested while one port is stalled and withdrawn five
    cycles later: no reset, and both ports carry on after the cut packet.
    With after_loss the request comes after the lock was lost in the silence
    that follows the frames, while the FFT still drains their symbols."""
    harness = await start(dut)
    report = Report(dut._log)
    connected, ant_en = all_antennas(harness)
    cfg = Config(n=256, l=32, b=8, d=12, bits=4, k=4)
    # the first symbol leaves the FFT about 2^(LOG2_NMAX+1) groups after its window
    frames = 3 if after_loss else 5 + (2 << harness.log2_nmax) // cfg.frame_len
    stimulus = scenario.build([cfg] * frames, harness.num_ant, connected, seed=61)
    settings = await setup(harness, cfg, ant_en, dc_shift=DC_SHIFT_STRICT)
    await start_play(harness, stimulus)
    if after_loss:
        assert await wait_lock(harness, 200000) is not None, "no lock"
        assert await wait_lock_lost(harness, 400000), "the lock outlasted the silence"
    else:
        assert await wait_mid_packet(harness, 200000), "no packet reached the soft-bit port"
    if stalled == "sb":
        dut.sb_ready_low.value = 1
    else:
        assert await wait_report_open(harness, 40000), "no report reached the report port"
        dut.rp_ready_low.value = 1
    request = await request_and_withdraw(harness, report)
    await release_ports(harness)

    stats = await end_of_frames(harness, stimulus)
    if after_loss:
        report.note(f"statistics after the request: {stats}")
        report.check(stats["LOCK_ACQ"] == 1 and stats["LOCK_LOST"] == 1,
                     f"lock acquired {stats['LOCK_ACQ']} and lost {stats['LOCK_LOST']} times")
    else:
        check_locked_run(report, stats)
    windows, delivered = await check_withdrawal(report, harness, stimulus, settings, request,
                                                cfg.symbol_len, cut_open=stalled == "sb")
    hold_to_float(report, stimulus, windows, delivered, ant_en, noiseless=True)
    report.done()


@cocotb.test()
async def srst_withdrawn_decoder_stall(dut):
    """Soft reset withdrawn with the soft-bit port stalled inside a packet."""
    await withdrawn_request(dut, "sb")


@cocotb.test()
async def srst_withdrawn_report_stall(dut):
    """Soft reset withdrawn with the report port stalled inside a report."""
    await withdrawn_request(dut, "rp")


@cocotb.test()
async def srst_withdrawn_lock_lost(dut):
    """Soft reset withdrawn with the report port stalled inside a report,
    after the loss of lock, while symbols still drain."""
    await withdrawn_request(dut, "rp", after_loss=True)


# Symbol whose packet the request cuts, and the stall before the request of
# the held-symbol case in symbol periods, which leaves two whole symbols
# behind the presented one in the output buffer
WITHDRAW_SEQ = 6
WITHDRAW_HELD_PERIODS = 3


async def withdrawn_at_symbol(dut, held):
    """Soft-bit TREADY low inside the packet of WITHDRAW_SEQ, or with held
    from the TLAST before it for three symbol periods, then the request and
    its withdrawal five cycles later, then TREADY high."""
    harness = await start(dut)
    report = Report(dut._log)
    connected, ant_en = all_antennas(harness)
    cfg = Config(n=256, l=32, b=8, d=12, bits=4, k=4)
    frames = 5 + (2 << harness.log2_nmax) // cfg.frame_len
    stimulus = scenario.build([cfg] * frames, harness.num_ant, connected, seed=61)
    settings = await setup(harness, cfg, ant_en, dc_shift=DC_SHIFT_STRICT)
    await start_play(harness, stimulus)
    if held:
        stalled = await stall_before(harness, WITHDRAW_SEQ, 400000)
        assert stalled, f"no symbol delivered before seq {WITHDRAW_SEQ}"
        await ClockCycles(dut.clk, 4 * cfg.symbol_len * WITHDRAW_HELD_PERIODS)
    else:
        stalled = await stall_inside(harness, WITHDRAW_SEQ, 400000)
        assert stalled, f"symbol {WITHDRAW_SEQ} never reached the soft-bit port"
    request = await request_and_withdraw(harness, report)
    await release_ports(harness)

    check_locked_run(report, await end_of_frames(harness, stimulus))
    windows, delivered = await check_withdrawal(report, harness, stimulus, settings, request,
                                                cfg.symbol_len, cut_open=True)
    cut = [out.seq for out in delivered if any(u["abort"] for u in out.users)]
    report.check(cut == [WITHDRAW_SEQ], f"symbols {cut} cut, where seq {WITHDRAW_SEQ} was open")
    hold_to_float(report, stimulus, windows, delivered, ant_en, noiseless=True)
    report.done()


@cocotb.test()
async def srst_withdrawn_open_symbol(dut):
    """Soft reset withdrawn with soft-bit TREADY low inside symbol 6: only its
    rest lost, every report delivered."""
    await withdrawn_at_symbol(dut, held=False)


@cocotb.test()
async def srst_withdrawn_held_symbols(dut):
    """Soft reset withdrawn after soft-bit TREADY was low for three symbol
    periods before symbol 6: the symbols held whole delivered after it."""
    await withdrawn_at_symbol(dut, held=True)


# -----------------------------------------------------------------------------
# Loss of lock in the cycle of a symbol issue
# -----------------------------------------------------------------------------

# ACCESS cycle of the write that clears RX_ENABLE, in cycles after the last
# beat of a soft-bit symbol, by LOG2_NMAX. Window control then issues a
# symbol in the cycle in which the lock falls.
LOSS_PHASE = {12: 32, 11: 1111}


async def wait_last_beat(harness, limit):
    """Cycle of the next TLAST transfer on the soft-bit port."""
    dut = harness.dut
    for _ in range(0, limit, 256):
        if int(dut.sb_count.value):
            break
        await ClockCycles(dut.clk, 256)
    for _ in range(limit):
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(dut.sb_tvalid.value) and int(dut.sb_tready.value) and int(dut.sb_tlast.value):
            return int(dut.cycle.value)
    return None


@cocotb.test()
async def lock_loss_at_issue(dut):
    """RX_ENABLE cleared so that the lock falls in the cycle of a symbol issue:
    every issued symbol reported once, in seq order, the open ones aborted."""
    harness = await start(dut)
    report = Report(dut._log)
    connected, ant_en = all_antennas(harness)
    cfg = Config(n=256, l=64, b=8, d=24, bits=2, k=3)
    phase = LOSS_PHASE[harness.log2_nmax]
    # the first symbol leaves the FFT about 2^(LOG2_NMAX+1) groups after its window
    frames = 4 + (2 << harness.log2_nmax) // cfg.frame_len
    stimulus = scenario.build([cfg] * frames, harness.num_ant, connected, seed=71)
    settings = await setup(harness, cfg, ant_en, dc_shift=DC_SHIFT_STRICT)
    await start_play(harness, stimulus)

    last = await wait_last_beat(harness, 400000)
    assert last is not None, "no soft-bit symbol after lock"
    (_, _, _, clear), = await harness.apb_sequence(
        [(HDL["RA_CTRL"], 0)], start_when=lambda c: c == last + phase - 1)
    report.check(clear == last + phase, f"clear {clear - last} cycles after TLAST")

    stats = await end_of_frames(harness, stimulus)
    report.note(f"statistics at the end of the frames: {stats}")
    report.check(stats["LOCK_ACQ"] == 1, f"lock acquired {stats['LOCK_ACQ']} times")
    report.check(stats["RP_DROP"] == 0, f"{stats['RP_DROP']} reports dropped")
    windows, delivered, tail = await finish_and_collect(harness, stimulus, report)
    report.check(not tail.beats, f"{len(tail.beats)} beats after the last TLAST")
    scenario.compare_chain(report, windows, delivered, settings)
    beats = harness.reports()
    scenario.check_reports(report, beats, windows)
    seqs = check_report_seqs(report, beats)

    # the reports of the symbols open at the fall of the lock carry FLAG_ABORT
    packets, _ = split_symbols(beats)
    after = [scenario.decode_report(p.beats) for p in packets
             if p.beats[0].cycle > clear and len(p.beats) == 3]
    aborted = [r["seq"] for r in after if r["flags"] & FLAG_ABORT]
    report.note(f"reports after the clear (seq, flags): "
                f"{[(r['seq'], r['flags']) for r in after]}")
    report.check(bool(aborted) and aborted == seqs[-len(aborted):],
                 f"aborted reports {aborted} are not the last ones of {seqs[-4:]}")
    report.done()


# -----------------------------------------------------------------------------
# Fine CFO loop after lock
# -----------------------------------------------------------------------------


@cocotb.test()
async def fine_cfo_after_lock(dut):
    """Carrier offsets of 0.14 to 0.5 subcarrier: from its first change after
    lock the NCO stays within the coarse error of the offset."""
    failures = []
    num_ant = int(dut.NUM_ANT.value)
    cases = ((Config(n=1024, l=256, b=16, d=6, bits=4, k=3), 0.464),
             (Config(n=1024, l=256, b=16, d=6, bits=4, k=3), -0.496),
             (Config(n=256, l=32, b=8, d=12, bits=8, k=4), 0.14))
    for cfg, offset in cases:
        harness = await start(dut)
        report = Report(dut._log)
        label = f"N {cfg.n}, offset {offset:+.3f}: "
        bound = CFO_SEARCH_GEAR[cfg.n]
        connected, ant_en = all_antennas(harness)
        stimulus = scenario.build([cfg] * 3, num_ant, connected, cfo=offset / cfg.n,
                                  tail=cfg.symbol_len, seed=81)
        await setup(harness, cfg, ant_en)
        await start_play(harness, stimulus)
        lock = await wait_lock(harness, 200000)
        if not report.check(lock is not None, f"{label}no lock"):
            failures += report.failures
            continue

        # NCO from its first change after lock to the third symbol of frame 2
        end = preamble_position(stimulus, 2) + 4 * 3 * cfg.symbol_len
        readings = []
        while int(dut.player_position.value) < end:
            value = subcarriers(await harness.read("NCO_INC"), cfg.n)
            if value or readings:
                readings.append((int(dut.player_position.value) // 4, value))
            await ClockCycles(dut.clk, cfg.symbol_len)
        errors = [abs(value - offset) for _, value in readings]
        if report.check(bool(readings), f"{label}the NCO never left 0"):
            worst = int(np.argmax(errors))
            report.note(f"{label}lock at group {lock}, NCO first {readings[0][1]:+.5f} at "
                        f"group {readings[0][0]}, worst error {errors[worst]:.5f} at group "
                        f"{readings[worst][0]}, last {readings[-1][1]:+.5f}")
            report.check(errors[worst] <= bound,
                         f"{label}NCO {errors[worst]:.5f} subcarrier from the offset, "
                         f"bound {bound}")
        await harness.wait_player(4 * len(stimulus.strobes.valid) + 8192)
        failures += report.failures
    assert not failures, f"{len(failures)} checks failed, first: {failures[0]}"


# -----------------------------------------------------------------------------
# Cut preambles after a restart and after the DC hold
# -----------------------------------------------------------------------------


async def check_relock(report, harness, stimulus, cfg, frame, label):
    """Lock on the preamble of the given frame, coarse CFO within its bound.

    The increment changes at the first symbol boundary after the lock, so it
    is read two symbols after the lock is seen.
    """
    lock = await wait_lock(harness, 400000)
    if not report.check(lock is not None, f"{label}no lock"):
        return
    await ClockCycles(harness.dut.clk, 4 * 2 * cfg.symbol_len)
    cfo = subcarriers(await harness.read("NCO_INC"), cfg.n)
    start = preamble_position(stimulus, frame) // 4
    report.note(f"{label}lock at group {lock}, {lock - start} groups after the preamble of "
                f"frame {frame}, coarse CFO {cfo:+.5f}")
    report.check(start + cfg.n // 2 <= lock < start + cfg.frame_len,
                 f"{label}lock {lock - start} groups from the preamble of frame {frame}, "
                 "so another preamble was taken")
    report.check(abs(cfo) <= CFO_SEARCH_GEAR[cfg.n],
                 f"{label}coarse CFO {cfo:+.5f} subcarrier, bound {CFO_SEARCH_GEAR[cfg.n]}")


# Groups from the preamble start to the clear of RX_ENABLE (negative) and to
# the set, for each restart
RESTARTS = ((-20, 80), (-20, 110))


@cocotb.test()
async def restart_cut_preamble(dut):
    """RX_ENABLE cleared just before a preamble and set inside it: the cut
    preamble is not taken, the next one is, within the CFO bound."""
    harness = await start(dut)
    report = Report(dut._log)
    connected, ant_en = all_antennas(harness)
    cfg = Config(n=256, l=64, b=8, d=24, bits=2, k=3)
    frames = 3 * len(RESTARTS) + 4
    stimulus = scenario.build([cfg] * frames, harness.num_ant, connected, seed=85)
    settings = await setup(harness, cfg, ant_en, dc_shift=DC_SHIFT_STRICT)
    await start_play(harness, stimulus)
    await check_relock(report, harness, stimulus, cfg, 0, "first lock: ")
    for number, (clear, restart) in enumerate(RESTARTS):
        cut = 3 + 3 * number
        begin = preamble_position(stimulus, cut)
        await until_position(harness, begin + 4 * clear)
        await harness.write("CTRL", 0)
        await until_position(harness, begin + 4 * restart)
        await harness.enable()
        await check_relock(report, harness, stimulus, cfg, cut + 1,
                           f"restart {restart} groups into frame {cut}: ")

    stats = await end_of_frames(harness, stimulus)
    report.note(f"statistics at the end of the frames: {stats}")
    report.check(stats["LOCK_ACQ"] == len(RESTARTS) + 1,
                 f"lock acquired {stats['LOCK_ACQ']} times for {len(RESTARTS)} restarts")
    report.check(stats["OVF"] == 0 and stats["OB_DROP"] == 0, "overflow or drop")
    report.check(Harness.field(stats["STATUS"], "STATUS", "LOCK") == 1, "not locked at the end")
    windows, delivered, tail = await finish_and_collect(harness, stimulus, report)
    report.check(not tail.beats, f"{len(tail.beats)} beats after the last TLAST")
    scenario.compare_chain(report, windows, delivered, settings)
    scenario.check_reports(report, harness.reports(), windows)
    for run in split_runs(windows):
        seqs = {d["seq"] for d, _ in run}
        out = [d for d in delivered if d.seq in seqs]
        if scenario.demodulated(run):
            hold_to_float(report, stimulus, run, out, ant_en, noiseless=True, first_frame=None,
                          at_most=0.0, check_zeros=True)
    report.done()


@cocotb.test()
async def hold_cut_preamble(dut):
    """From reset, the first preamble's plateau begins as the 2N hold ends:
    that preamble is not taken, the next one is, within the CFO bound."""
    failures = []
    cfg = Config(n=256, l=64, b=8, d=24, bits=2, k=3)
    for lead in (290, 318):
        harness = await start(dut)
        report = Report(dut._log)
        connected, ant_en = all_antennas(harness)
        stimulus = scenario.build([cfg] * 3, harness.num_ant, connected, lead=lead,
                                  tail=cfg.symbol_len, seed=87)
        await setup(harness, cfg, ant_en)
        await start_play(harness, stimulus)
        await check_relock(report, harness, stimulus, cfg, 1, f"preamble at group {lead}: ")
        lock_acq = await harness.statistic("LOCK_ACQ")
        report.check(lock_acq == 1, f"lock acquired {lock_acq} times")
        await harness.wait_player(4 * len(stimulus.strobes.valid) + 8192)
        failures += report.failures
    assert not failures, f"{len(failures)} checks failed, first: {failures[0]}"


# -----------------------------------------------------------------------------
# Combiner at a configuration change
# -----------------------------------------------------------------------------


def descriptor_configs():
    """Named-frame changes that shorten the prefix and the pilot spacing
    after frames whose last data symbol ends in guard subcarriers."""
    first = Config(n=256, l=48, b=16, d=24, bits=6, k=2)
    short = first.with_changes(l=8, b=8, d=6)
    wide = Config(n=512, l=64, b=8, d=24, bits=6, k=1)
    sets = [first, first, short, short, wide, wide, wide.with_changes(l=8, d=6),
            wide.with_changes(l=16, d=6), wide.with_changes(l=24, d=6),
            wide.with_changes(l=24, d=6)]
    return sets


@cocotb.test()
async def combiner_desc_at_cfg_change(dut):
    """Frame changes to a short prefix: every combined subcarrier carries its
    own symbol's descriptor, output bit-exact, every decision right."""
    harness = await start(dut)
    report = Report(dut._log)
    connected, ant_en = all_antennas(harness)
    configs = descriptor_configs()
    stimulus = scenario.build(configs, harness.num_ant, connected, seed=89)
    settings = await setup(harness, configs[0], ant_en, dc_shift=DC_SHIFT_STRICT)
    await start_play(harness, stimulus)
    lock = await wait_lock(harness, 200000, step=256)
    assert lock is not None, "no lock on the first preamble"
    frame0 = Harness.field(await harness.read("STATUS"), "STATUS", "FRAME")
    for index in range(1, len(configs)):
        if configs[index] == configs[index - 1]:
            continue
        await harness.configure(configs[index], frame=frame0 + index, immediate=False)
        for _ in range(1000):
            await ClockCycles(dut.clk, 256)
            pending = await harness.read("CFG_STATUS")
            if not Harness.field(pending, "CFG_STATUS", "PEND_VALID"):
                break
        report.check(not Harness.field(pending, "CFG_STATUS", "LATE"),
                     f"commit for frame {frame0 + index} applied late")

    stats = await end_of_frames(harness, stimulus)
    check_stats(report, stats)
    report.check(stats["CFG_LATE"] == 0 and stats["CFG_ILLEGAL"] == 0,
                 "a commit was late or refused")
    windows, delivered, tail = await finish_and_collect(harness, stimulus, report)
    report.check(not tail.beats, f"{len(tail.beats)} beats after the last TLAST")
    scenario.compare_chain(report, windows, delivered, settings)
    scenario.check_reports(report, harness.reports(), windows)
    hold_to_float(report, stimulus, windows, delivered, ant_en, noiseless=True, at_most=0.0,
                  check_zeros=True)
    report.done()


# -----------------------------------------------------------------------------
# Short resets
# -----------------------------------------------------------------------------


@cocotb.test()
async def rst_pulse_short(dut):
    """rst_n pulses of 2, 1 and 3 cycles with samples on the bus, then a new
    lock with bit-exact output and exact decisions."""
    harness = await start(dut)
    report = Report(dut._log)
    connected, ant_en = all_antennas(harness)
    cfg, stimulus = reset_stimulus(harness, 93)
    await setup(harness, cfg, ant_en)
    await start_play(harness, stimulus)
    assert await wait_mid_packet(harness, 200000), "no packet reached the soft-bit port"
    for width in (2, 1, 3):
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, width)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        harness.new_epoch()
        status = await harness.read("STATUS")
        report.check(Harness.field(status, "STATUS", "LOCK") == 0,
                     f"locked after a reset of {width} cycles")
        settings = await setup(harness, cfg, ant_en)
        await ClockCycles(dut.clk, 64 + 8 * width)
    await check_after_reset(report, harness, stimulus, settings, "after the resets: ")
    report.done()


# Cycles from the LOCK_ACQ event to the ACCESS cycle of the soft-reset write.
# The first region of the lock is issued 26 cycles after the event on both
# builds, and the receive path enters reset four cycles after the write, so
# each of these writes lands between the lock's first region and the reset.
SRST_AFTER_LOCK = (23, 24, 25)


async def wait_irq(harness, limit):
    dut = harness.dut
    for _ in range(limit):
        await FallingEdge(dut.clk)
        if int(dut.irq.value):
            return int(dut.cycle.value)
    return None


@cocotb.test()
async def srst_after_lock_read(dut):
    """CTRL.SOFT_RESET written just after the first lock, before its first
    region reaches the reset: reset, new lock, bit-exact output and exact
    decisions."""
    report = Report(dut._log)
    cfg = Config(n=256, l=32, b=8, d=12, bits=4, k=3)
    for number, offset in enumerate(SRST_AFTER_LOCK):
        final = number == len(SRST_AFTER_LOCK) - 1
        label = f"write {offset} cycles after the lock: "
        harness = await start(dut)
        connected, ant_en = all_antennas(harness)
        stimulus = scenario.build([cfg] * (7 if final else 3), harness.num_ant, connected,
                                  tail=None if final else cfg.symbol_len, seed=95)
        settings = await setup(harness, cfg, ant_en)
        await harness.write("IRQ_ENABLE", 1 << HDL["EV_LOCK_ACQ"])
        await start_play(harness, stimulus)

        # irq follows an event two cycles later
        raised = await wait_irq(harness, 200000)
        assert raised is not None, f"{label}no lock on the first preamble"
        (_, _, _, write), = await harness.apb_sequence(
            [(HDL["RA_CTRL"], ENABLE | SOFT_RESET)],
            start_when=lambda c, at=raised - 2 + offset - 1: c == at)
        report.check(write == raised - 2 + offset,
                     f"{label}written {write - raised + 2} cycles after the lock")
        status = await harness.read("STATUS")
        report.check(Harness.field(status, "STATUS", "LOCK") == 1, f"{label}no lock in STATUS")
        done = False
        for _ in range(64):
            await ClockCycles(dut.clk, 32)
            if Harness.field(await harness.read("STATUS"), "STATUS", "SRST_DONE"):
                done = True
                break
        report.check(done, f"{label}soft reset did not take effect")
        harness.new_epoch()
        await harness.write("CTRL", ENABLE)
        if final:
            await check_after_reset(report, harness, stimulus, settings, label)
        else:
            report.check(await wait_lock(harness, 200000) is not None,
                         f"{label}no lock after the soft reset")
            await harness.wait_player(4 * len(stimulus.strobes.valid) + 8192)
    report.done()


# -----------------------------------------------------------------------------
# DC removal dwell at g + n = 16
# -----------------------------------------------------------------------------

DC_LOW_GEAR = 6


def gear_end(gear, n_code, low=DC_LOW_GEAR):
    """Groups from lock to the end of a gear, all gears at one N."""
    return sum(1 << (g + n_code) for g in range(low, gear + 1))


@cocotb.test()
async def dc_gear_dwell_n2048(dut):
    """Lock at N 256, a change to N 2,048 while the removal is at gear 12: the
    removal then dwells 2^16 groups at gear 13 and steps to 14, locked."""
    harness = await start(dut)
    report = Report(dut._log)
    connected, ant_en = all_antennas(harness)
    dc_shift = HDL["RV_DC_SHIFT"]
    small = Config(n=256, l=32, b=8, d=12, bits=2, k=3)
    large = Config(n=2048, l=64, b=8, d=12, bits=2, k=3)

    # gear 12 runs from 4,032 to 8,128 groups after the lock at N 256, and
    # gear 13 for 2^16 groups at N 2,048
    twelve = (gear_end(11, 0), gear_end(12, 0))
    step = twelve[1] + (1 << (13 + large.n_code))
    change = 6
    margin = 2048
    large_frames = -(-(step + margin - (change - 1) * small.frame_len) // large.frame_len)
    configs = [small] * change + [large] * large_frames
    stimulus = scenario.build(configs, harness.num_ant, connected, tail=large.symbol_len,
                              seed=97)
    await setup(harness, small, ant_en)
    report.check(await harness.read("DC_SHIFT") == dc_shift and dc_shift >= 14,
                 f"DC_SHIFT {dc_shift} leaves no gear 13 below it")
    await start_play(harness, stimulus)
    lock = await wait_lock(harness, 200000)
    assert lock is not None, "no lock on the first preamble"
    frame0 = Harness.field(await harness.read("STATUS"), "STATUS", "FRAME")
    await harness.configure(large, frame=frame0 + change, immediate=False)
    applied = None
    for _ in range(4000):
        await ClockCycles(dut.clk, 32)
        status = await harness.read("CFG_STATUS")
        if not Harness.field(status, "CFG_STATUS", "PEND_VALID"):
            applied = int(dut.player_position.value) // 4
            break
    if report.check(applied is not None, "the N change was never applied"):
        report.note(f"lock at group {lock}, N 2,048 from group {applied}, "
                    f"{applied - lock} groups after the lock; gear 12 spans {twelve}")
        report.check(twelve[0] + 64 <= applied - lock <= twelve[1] - 64,
                     f"the N change came {applied - lock} groups after the lock, "
                     f"outside gear 12 {twelve}")
    report.check(not Harness.field(status, "CFG_STATUS", "LATE"), "the N change was late")

    # past the step from gear 13, still locked
    await until_position(harness, 4 * (lock + step + margin // 2))
    stats = {e: await harness.statistic(e) for e in ("LOCK_ACQ", "LOCK_LOST", "PRE_MISS")}
    status = await harness.read("STATUS")
    report.note(f"statistics after the step from gear 13: {stats}")
    report.check(Harness.field(status, "STATUS", "LOCK") == 1, "lock lost")
    report.check(stats["LOCK_ACQ"] == 1 and stats["LOCK_LOST"] == 0,
                 f"lock acquired {stats['LOCK_ACQ']} and lost {stats['LOCK_LOST']} times")
    await harness.wait_player(4 * len(stimulus.strobes.valid) + 8192)
    report.done()
