# =============================================================================
# test_top_report.py : top-level tests of report delivery
# =============================================================================

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from vzmodel.tx import Config

import scenario
from scenario import Report
from test_top import collect, play, setup, start
from test_top_tracking import sample_cycles
from vztop import HDL, Harness, split_symbols

ENABLE = 1 << HDL["RF_CTRL_RX_ENABLE_LSB"]
FLAG_ABORT = 1 << HDL["FLAG_ABORT"]
FLAG_LOCK_FIRST = 1 << HDL["FLAG_LOCK_FIRST"]


# -----------------------------------------------------------------------------
# Common steps
# -----------------------------------------------------------------------------


def decode_all(report, beats, label=""):
    """Every report packet decoded; close-out packets and open beats fail."""
    packets, tail = split_symbols(beats)
    report.check(not tail.beats, f"{label}{len(tail.beats)} report beats after the last TLAST")
    cut = [p for p in packets if any(b.user & 1 for b in p.beats) or len(p.beats) != 3]
    report.check(not cut, f"{label}{len(cut)} report packets cut or closed out without a "
                          "soft reset")
    return [scenario.decode_report(p.beats) for p in packets if p not in cut]


def check_delivery(report, decoded, windows, rp_drop, label=""):
    """Every issued symbol reported once, in seq order from 0, none dropped."""
    seqs = [r["seq"] for r in decoded]
    last = max(seqs + [d["seq"] for d, _ in windows] + [0])
    missing = sorted(set(range(last + 1)) - set(seqs))
    report.check(not missing, f"{label}{len(missing)} reports never delivered, seqs "
                              f"{missing[:12]}")
    steps = [(a, b) for a, b in zip(seqs, seqs[1:]) if b != a + 1]
    report.check(not steps, f"{label}report seqs not consecutive at {steps[:4]}")
    report.check(rp_drop == 0, f"{label}RP_DROP {rp_drop} while TREADY stayed high")


def lock_periods(decoded):
    """Reports split at each report of a first region."""
    periods = []
    for r in decoded:
        if r["flags"] & FLAG_LOCK_FIRST or not periods:
            periods.append([])
        periods[-1].append(r)
    return periods


def check_lock_changes(report, decoded, windows, lock_acq, label=""):
    """Report flags at every loss of lock and every new lock.

    At a loss of lock the symbols whose estimates had not arrived are
    reported with FLAG_ABORT and spread 0, and estimates arrive in seq
    order, so the aborted reports of a lock are its last ones. Every lock
    but the last of the run ends that way. A first region is a data symbol
    of the lock frame, which is never demodulated, with a move of 0.
    """
    periods = lock_periods(decoded)
    firsts = [p[0] for p in periods if p[0]["flags"] & FLAG_LOCK_FIRST]
    report.check(len(firsts) == len(periods) and len(firsts) == lock_acq,
                 f"{label}{len(firsts)} reports of a first region in {len(periods)} lock "
                 f"periods for {lock_acq} locks")
    bad = [(r["seq"], r["sym"], r["move"], r["demod"], r["snr_present"]) for r in firsts
           if r["sym"] == 0 or r["move"] != 0 or r["demod"] or r["snr_present"]]
    report.check(not bad, f"{label}first-region reports not a tracking-only data symbol "
                          f"with move 0, (seq, symbol, move, demod, SNR present) {bad[:3]}")
    for number, period in enumerate(periods):
        aborted = [bool(r["flags"] & FLAG_ABORT) for r in period]
        head = aborted.index(True) if True in aborted else len(period)
        late = [r["seq"] for r in period[head:] if not r["flags"] & FLAG_ABORT]
        report.check(not late, f"{label}lock from seq {period[0]['seq']}: seqs {late[:4]} "
                               "without FLAG_ABORT after an aborted report")
        if number < len(periods) - 1:
            report.check(head < len(period),
                         f"{label}lock from seq {period[0]['seq']}: no report with FLAG_ABORT "
                         f"before the new lock at seq {periods[number + 1][0]['seq']}")
    windowed = {d["seq"] for d, _ in windows}
    cancelled = [r["seq"] for r in decoded if r["seq"] not in windowed and r["demod"]]
    report.check(not cancelled, f"{label}{len(cancelled)} symbols never windowed reported "
                                f"as demodulated, first seqs {cancelled[:3]}")
    return periods


def note_reports(report, decoded, first, count, base, label=""):
    lines = [f"{r['seq']}:{(r['frame'] - base) & 0xFFFF}.{r['sym']}/{r['flags']:02x}"
             f"{'d' if r['demod'] else '-'}{'s' if r['snr_present'] else ''}"
             f"/{r['move']}/{r['timing']}/{r['spread']}"
             for r in decoded if 0 <= r["seq"] - first < count]
    report.note(f"{label}reports (seq:frame.symbol/flags, d demodulated, s SNR/move/timing/"
                "spread): " + " ".join(lines))


async def delivery_run(harness, report, stimulus, cfg, label, writes=(), during=None):
    """Plays the stimulus with TREADY high on both streams and checks the
    soft bits against the chain and every report for delivery.

    during is started once the player runs. Returns the statistics at the
    end of the frames, the windows and the decoded reports.
    """
    ant_en = (1 << harness.num_ant) - 1
    for name, value in writes:
        await harness.write(name, value)
    settings = await setup(harness, cfg, ant_en)
    task = cocotb.start_soon(during()) if during is not None else None
    stats = await play(harness, stimulus)
    if task is not None:
        report.check(task.done(), f"{label}register writes still running at the end")
    rp_drop = await harness.statistic("RP_DROP")
    report.note(f"{label}statistics at the end of the frames: {stats}, RP_DROP after the "
                f"drain {rp_drop}")
    windows, delivered, tail = collect(harness, report)
    report.check(not tail.beats, f"{label}{len(tail.beats)} soft-bit beats after the last TLAST")
    report.check(stats["OVF"] == 0 and stats["OB_DROP"] == 0,
                 f"{label}{stats['OVF']} input overflows, {stats['OB_DROP']} output-buffer drops")
    report.check(Harness.field(stats["STATUS"], "STATUS", "LOCK") == 1,
                 f"{label}not locked at the end of the frames")
    scenario.compare_chain(report, windows, delivered, settings, label)
    scenario.check_reports(report, harness.reports(), windows, label)
    decoded = decode_all(report, harness.reports(), label)
    check_delivery(report, decoded, windows, rp_drop, label)
    return stats, windows, decoded


# -----------------------------------------------------------------------------
# New lock after a missed preamble
# -----------------------------------------------------------------------------

RELOCK_CFG = Config(n=256, l=32, b=8, d=12, bits=4, k=16)
RELOCK_SEEDS = (1301, 1302, 1303, 1304)
# Lock frame 0, frames 1 and 2 demodulated, the preamble of frame 3 sent as
# zeros and a new lock at frame 4
RELOCK_ZERO_FRAME = 3
RELOCK_FRAMES = 8


@cocotb.test()
async def reports_relock_ready(dut):
    """LOL_COUNT 1 and one preamble of zeros: every report delivered in order
    across the loss of lock and the new lock, RP_DROP 0, TREADY high."""
    cfg = RELOCK_CFG
    report = Report(dut._log)
    for seed in RELOCK_SEEDS:
        label = f"seed {seed}: "
        harness = await start(dut)
        num_ant = harness.num_ant
        rng = np.random.default_rng(seed)
        stimulus = scenario.build([cfg] * RELOCK_FRAMES, num_ant, list(range(num_ant)),
                                  paths=scenario.flat_gains(rng, num_ant), seed=seed)
        preamble = next(s for s in stimulus.symbols
                        if s.frame == RELOCK_ZERO_FRAME and s.index == 0)
        first, last = sample_cycles(stimulus, preamble.start, preamble.end)
        stimulus.strobes.i[first:last] = 0
        stimulus.strobes.q[first:last] = 0
        stats, windows, decoded = await delivery_run(harness, report, stimulus, cfg, label,
                                                     writes=(("LOL_COUNT", 1),))
        report.check((stats["LOCK_ACQ"], stats["LOCK_LOST"], stats["PRE_MISS"]) == (2, 1, 1),
                     f"{label}lock acquired {stats['LOCK_ACQ']} and lost {stats['LOCK_LOST']} "
                     f"times, {stats['PRE_MISS']} preambles missed, expected 2, 1 and 1")
        periods = check_lock_changes(report, decoded, windows, stats["LOCK_ACQ"], label)
        if len(periods) < 2:
            continue
        base = periods[0][0]["frame"]
        report.check(((periods[1][0]["frame"] - base) & 0xFFFF) == RELOCK_ZERO_FRAME + 1,
                     f"{label}new lock in frame {(periods[1][0]['frame'] - base) & 0xFFFF}, "
                     f"expected {RELOCK_ZERO_FRAME + 1}")
        early = [r["seq"] for r in periods[0] if r["flags"] & FLAG_ABORT
                 and ((r["frame"] - base) & 0xFFFF) < RELOCK_ZERO_FRAME]
        report.check(not early, f"{label}seqs {early[:4]} before the missed preamble aborted")
        missed = next((r for r in periods[0] if ((r["frame"] - base) & 0xFFFF)
                       == RELOCK_ZERO_FRAME and r["sym"] == 0), None)
        if report.check(missed is not None, f"{label}no report of the missed preamble"):
            note_reports(report, decoded, missed["seq"] - 2, 24, base, label)
        demodulated = {(r["frame"] - base) & 0xFFFF for r in periods[1] if r["demod"]}
        report.check(RELOCK_ZERO_FRAME + 2 in demodulated,
                     f"{label}frame {RELOCK_ZERO_FRAME + 2} not demodulated after the new lock, "
                     f"frames {sorted(demodulated)}")
    report.done()


# -----------------------------------------------------------------------------
# Receiver disabled and enabled in lock
# -----------------------------------------------------------------------------

TOGGLE_CFG = Config(n=256, l=64, b=8, d=24, bits=2, k=3)
TOGGLE_SEED = 1311
TOGGLE_BEATS = 200
# Cycles from the last beat of a 200-beat symbol to the write of CTRL 0, one
# toggle per entry, and from that write to the write of CTRL 1
TOGGLE_DELAYS = (43, 47, 51, 45, 49)
TOGGLE_OFF = 40
# Symbols of 200 beats delivered between two toggles
TOGGLE_EVERY = 1
TOGGLE_FRAMES = 26


async def sb_symbol_ends(harness, beats):
    """Cycle of the last beat of the next delivered symbol of the given size."""
    dut = harness.dut
    count = 0
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(dut.sb_tvalid.value) and int(dut.sb_tready.value):
            count += 1
            if int(dut.sb_tlast.value):
                if count == beats:
                    return int(dut.cycle.value)
                count = 0


async def toggle_enable(harness, report, log, label):
    """CTRL 0 and back to 1 after delivered 200-beat symbols, once per delay.

    STATUS is read in the two cycles before the write of CTRL 0, so that
    each toggle is known to end a lock or a search.
    """
    dut = harness.dut
    demod = False
    for _ in range(400):
        demod = Harness.field(await harness.read("STATUS"), "STATUS", "DEMOD")
        if demod:
            break
        await ClockCycles(dut.clk, 1024)
    if not report.check(demod, f"{label}no demodulated frame before the toggles"):
        return
    for delay in TOGGLE_DELAYS:
        for _ in range(TOGGLE_EVERY):
            end = await sb_symbol_ends(harness, TOGGLE_BEATS)
        (status, _, _, _), (_, _, _, off) = await harness.apb_sequence(
            [(HDL["RA_STATUS"], None), (HDL["RA_CTRL"], 0)],
            start_when=lambda c, at=end + delay - 3: c == at)
        (_, _, _, on), = await harness.apb_sequence(
            [(HDL["RA_CTRL"], ENABLE)],
            start_when=lambda c, at=off + TOGGLE_OFF - 1: c == at)
        report.check((off - end, on - off) == (delay, TOGGLE_OFF),
                     f"{label}CTRL written {off - end} and {on - off} cycles apart, "
                     f"planned {delay} and {TOGGLE_OFF}")
        log.append((end, off, on, Harness.field(status, "STATUS", "LOCK")))


@cocotb.test()
async def reports_ctrl_toggle_ready(dut):
    """RX_ENABLE cleared 43 to 51 cycles after a 200-beat symbol and set 40
    cycles later, several times: every report delivered in order, RP_DROP 0,
    TREADY high."""
    cfg = TOGGLE_CFG
    label = ""
    report = Report(dut._log)
    harness = await start(dut)
    num_ant = harness.num_ant
    rng = np.random.default_rng(TOGGLE_SEED)
    stimulus = scenario.build([cfg] * TOGGLE_FRAMES, num_ant, list(range(num_ant)),
                              paths=scenario.flat_gains(rng, num_ant), seed=TOGGLE_SEED)
    toggles = []

    async def during():
        await toggle_enable(harness, report, toggles, label)

    stats, windows, decoded = await delivery_run(harness, report, stimulus, cfg, label,
                                                 during=during)
    report.note(f"toggles (last beat, CTRL 0, CTRL 1 cycles, locked): {toggles}")
    report.check(len(toggles) == len(TOGGLE_DELAYS),
                 f"{len(toggles)} of {len(TOGGLE_DELAYS)} toggles made")
    locked = sum(t[3] for t in toggles)
    report.check(locked >= 2, f"only {locked} toggles in lock")
    report.check((stats["LOCK_ACQ"], stats["LOCK_LOST"]) == (locked + 1, locked),
                 f"lock acquired {stats['LOCK_ACQ']} and lost {stats['LOCK_LOST']} times for "
                 f"{locked} toggles in lock")
    periods = check_lock_changes(report, decoded, windows, stats["LOCK_ACQ"], label)
    if len(periods) > 1:
        base = periods[0][0]["frame"]
        aborted = [r["seq"] for r in decoded if r["flags"] & FLAG_ABORT]
        if aborted:
            note_reports(report, decoded, aborted[0] - 4, 24, base)
        report.check(any(r["demod"] for r in periods[-1]),
                     "no demodulated symbol after the last toggle")
    report.done()
