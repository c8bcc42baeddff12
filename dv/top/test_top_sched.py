# =============================================================================
# test_top_sched.py : top-level tests of the lock step and window schedule
# =============================================================================

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles

from vzmodel import channel, rx_float, tx
from vzmodel.tx import Config, Transmitter

import scenario
from scenario import Report
from test_top import (FLOAT_MARGIN, acquisition_case, check_stats, collect, float_errors,
                      play, real_windows, setup, start)
from vztop import HDL, Harness


# -----------------------------------------------------------------------------
# Stimulus with timing jumps
# -----------------------------------------------------------------------------
# The lock step is the prefix-end error of the first estimate, which the
# tests set by changing the link near the lock preamble, so the step reaches
# a chosen size without searching for a channel realization. A jump of the
# link delay after an intact preamble moves the symbols after it late by all
# of the jump. A jump back to no delay at the end of the lock preamble cuts
# its last samples, which ends the acquisition run early and so times the
# preamble late by part of the jump, as the acquisition model below gives.
# Each test checks that its step was reached.


def delayed(paths, delay):
    return [channel.Multipath(p.delays + delay, p.taps) for p in paths]


def symbol_starts(configs, seed):
    _, symbols = Transmitter(seed).frames(configs)
    return {(s.frame, s.index): s.start for s in symbols}


def jump_build(configs, num_ant, paths, changes, snr=None, seed=1, drift=0.0):
    """Frames whose link changes near symbol starts.

    changes holds (frame, symbol, samples after the symbol start, delay) in
    time order; the first entry holds from the start of the run.
    A jump to a shorter delay drops samples before the change, a jump to a
    longer one repeats them. A symbol takes the delay in force at its body.
    """
    connected = list(range(num_ant))
    starts = symbol_starts(configs, seed)
    marks = [(starts[(f, j)] + after, delay) for f, j, after, delay in changes]
    switches = [(first, delayed(paths, delay)) for first, delay in marks[1:]]
    stimulus = scenario.build(configs, num_ant, connected, paths=delayed(paths, marks[0][1]),
                              snr=snr, drift=drift, seed=seed, switches=switches)

    def delay_of(symbol):
        current = marks[0][1]
        for first, delay in marks:
            if symbol.body_start >= first:
                current = delay
        return current

    return stimulus, delay_of


def late_lock(jump):
    """Changes that delay the lock preamble alone by jump."""
    return [(0, 0, 0, jump), (0, 1, 0, 0)]


def acquisition_late(stimulus, cfg, plateau=16):
    """Lateness of the acquisition timing against the symbols after the preamble.

    The run-midpoint rule of the acquisition specification in floating point
    on the received samples: |P| >= Ta·R over the last N/2 samples, the first
    run of plateau to 2N samples, acq_pre_time = m - (N - 1) - L/2.
    """
    n, half = cfg.n, cfg.n // 2
    ta = HDL["RV_ACQ_THRESH"] / 65536
    size = stimulus.rows.shape[1]
    p = np.zeros(size, complex)
    e_cur = np.zeros(size)
    e_half = np.zeros(size)

    def window_sum(x):
        total = np.cumsum(np.concatenate([np.zeros(half, x.dtype), x]))
        return total - np.concatenate([np.zeros(half, x.dtype), total[:-half]])

    for row in stimulus.rows:
        p += window_sum(row[half:] * np.conj(row[:-half]))
        e_cur += window_sum(np.abs(row[half:]) ** 2)
        e_half += window_sum(np.abs(row[:-half]) ** 2)
    energy = np.maximum(e_cur, e_half)
    above = (energy > 0) & (np.abs(p) >= ta * energy)
    above[:n] = False
    edges = np.flatnonzero(np.diff(np.concatenate([[0], above.astype(np.int8), [0]])))
    for first, end in zip(edges[::2], edges[1::2]):
        if plateau <= end - first <= 2 * n:
            middle = first + (end - 1 - first) // 2
            return middle - (n - 1) - cfg.l // 2 - stimulus.lead
    return None


def jump_after_lock(delay):
    """Changes that move every symbol after the lock preamble late by delay."""
    return [(0, 0, 0, 0), (0, 1, 0, delay)]


def window_starts(stimulus, windows, base, delay_of, reach=160):
    """Window start minus body start of the symbol as received, every window.

    Returns {seq: (desc, offset, absolute start in received samples)}.
    """
    row = stimulus.rows[0]
    antenna = stimulus.connected[0]
    tx_by_key = {(s.frame, s.index): s for s in stimulus.symbols}
    found = {}
    for desc, samples in windows:
        sym = tx_by_key.get(((desc["frame"] - base) & 0xFFFF, desc["sym"]))
        if sym is None:
            continue
        n, l = sym.cfg.n, sym.cfg.l
        body = stimulus.lead + sym.body_start + delay_of(sym)
        first = max(body - l - reach, 0)
        segment = row[first: body + n + reach]
        window = samples[antenna] - samples[antenna].mean()
        if segment.size < window.size:
            continue
        corr = np.abs(np.correlate(segment, window, mode="valid"))
        start = first + int(np.argmax(corr))
        found[desc["seq"]] = (desc, start - body, start)
    return found


def lock_base(report, decoded, label=""):
    """Frame number of the lock frame, from the report of the first region."""
    first = [r for r in decoded if r["flags"] >> HDL["FLAG_LOCK_FIRST"] & 1]
    if not report.check(bool(first), f"{label}no report of a first region"):
        return None, None
    return first[0]["frame"], first[0]["seq"]


def judge_decisions(report, stimulus, windows, delivered, base, frames, ant_en, label=""):
    """Hard decisions of the given transmitted frames, held to the float chain."""
    chosen = [(d, x) for d, x in windows if ((d["frame"] - base) & 0xFFFF) in frames]
    weights = {m.seq: m.weights for m in report.model_symbols}
    float_wrong, _ = float_errors(chosen, stimulus, base, ant_en, weights)
    tx_by_key = {(s.frame, s.index): s for s in stimulus.symbols}
    data = {d["seq"]: d for d, _ in scenario.demodulated(chosen) if d["sym"]}
    wrong = zeros = total = 0
    for out in delivered:
        desc = data.get(out.seq)
        if desc is None or any(u["abort"] for u in out.users):
            continue
        sym = tx_by_key.get(((desc["frame"] - base) & 0xFFFF, desc["sym"]))
        if sym is None:
            continue
        llr = np.array([scenario.llr_values(b.data, sym.cfg.bits) for b in out.beats]).reshape(-1)
        if not report.check(llr.size == sym.bits.size,
                            f"{label}seq {out.seq}: {llr.size} soft bits for {sym.bits.size}"):
            continue
        wrong += np.count_nonzero(((llr < 0) & (sym.bits == 0)) | ((llr > 0) & (sym.bits == 1)))
        zeros += np.count_nonzero(llr == 0)
        total += llr.size
    allow = 0 if float_wrong == 0 else float_wrong + FLOAT_MARGIN * total
    report.note(f"{label}frames {sorted(frames)}: {wrong} of {total} decisions wrong, "
                f"{zeros} zero, float chain {float_wrong}")
    report.check(total > 0, f"{label}no decision in frames {sorted(frames)}")
    report.check(wrong <= allow, f"{label}{wrong} of {total} decisions wrong in frames "
                                 f"{sorted(frames)}, float chain {float_wrong}")
    if float_wrong == 0:
        report.check(zeros == 0, f"{label}{zeros} soft bits zero on an exact channel")


def check_frames_whole(report, decoded, windows, base, configs, stats, label=""):
    """Every tracked frame is windowed whole or counted in FRAME_SKIP.

    A frame counted as skipped has none of its data symbols windowed and
    reports them as not demodulated. Its preamble may have no report, because
    a preamble skipped to keep the correlation order is not issued.
    """
    reports = {((r["frame"] - base) & 0xFFFF, r["sym"]): r for r in decoded}
    windowed = {((d["frame"] - base) & 0xFFFF, d["sym"]) for d, _ in scenario.demodulated(windows)}
    skipped = []
    for frame in range(1, len(configs)):
        data = range(1, configs[frame].k + 1)
        missing = [j for j in range(configs[frame].k + 1) if (frame, j) not in reports]
        unissued_preamble = missing == [0] and (frame, 0) not in windowed
        if not report.check(not missing or unissued_preamble,
                            f"{label}frame {frame}: no report of symbols {missing}"):
            continue
        cut = [j for j in data if (frame, j) not in windowed]
        demod = [reports[(frame, j)]["demod"] for j in data]
        if unissued_preamble:
            if report.check(len(cut) == len(data) and not any(demod),
                            f"{label}frame {frame}: preamble not issued, but data symbols "
                            f"{[j for j in data if j not in cut]} windowed or reported "
                            f"demodulated {demod}"):
                skipped.append(frame)
            continue
        if not cut and (frame, 0) in windowed and all(demod):
            continue
        if len(cut) == len(data) and not any(demod):
            skipped.append(frame)
            continue
        report.check(False, f"{label}frame {frame}: preamble windowed "
                            f"{(frame, 0) in windowed}, data symbols {sorted(cut)} not "
                            f"windowed, reported demodulated {demod}")
    report.note(f"{label}frames counted as skipped after the lock frame: {skipped}")
    report.check(stats["FRAME_SKIP"] == 1 + len(skipped),
                 f"{label}FRAME_SKIP {stats['FRAME_SKIP']}, expected the lock frame and "
                 f"{len(skipped)} frames not windowed whole")
    return skipped


async def commit_after_lock(harness, cfg, frames_ahead, result):
    """A commit of cfg for the frame frames_ahead after the lock frame."""
    dut = harness.dut
    for _ in range(2000):
        await ClockCycles(dut.clk, 64)
        status = await harness.read("STATUS")
        if Harness.field(status, "STATUS", "LOCK"):
            break
    else:
        result["error"] = "no lock"
        return
    frame = Harness.field(status, "STATUS", "FRAME")
    await harness.configure(cfg, frame=frame + frames_ahead, immediate=False)
    result["frame"] = frame
    result["cycle"] = int(dut.cycle.value)


async def play_checked(harness, report, stimulus, cfg, ant_en, label, commit=None):
    """Plays a stimulus from the setup of cfg on, with a named-frame commit
    after the lock when commit holds (config, frames ahead), and checks the
    delivered symbols against the chain and the reports against the windows.
    Returns the statistics, windows, delivered symbols, decoded reports and
    the lock frame base with its first sequence number."""
    settings = await setup(harness, cfg, ant_en)
    committed = {}
    if commit is not None:
        cocotb.start_soon(commit_after_lock(harness, commit[0], commit[1], committed))
    stats = await play(harness, stimulus)
    windows, delivered, _ = collect(harness, report)
    if commit is not None:
        report.check("frame" in committed, f"{label}commit not made: {committed}")
    report.note(f"{label}statistics at the end of the frames: {stats}")
    scenario.compare_chain(report, windows, delivered, settings, label)
    decoded = scenario.check_reports(report, harness.reports(), windows, label)
    base, first_seq = lock_base(report, decoded, label)
    return stats, windows, delivered, decoded, base, first_seq


async def jump_run(dut, configs, paths, changes, label, snr=None, writes=(), commit=None,
                   drift=0.0, seed=None):
    harness = await start(dut)
    report = Report(dut._log)
    num_ant = harness.num_ant
    ant_en = (1 << num_ant) - 1
    if seed is None:
        seed = configs[0].n + len(configs)
    stimulus, delay_of = jump_build(configs, num_ant, paths, changes, snr=snr, seed=seed,
                                    drift=drift)
    for name, value in writes:
        await harness.write(name, value)
    stats, windows, delivered, decoded, base, first_seq = await play_checked(
        harness, report, stimulus, configs[0], ant_en, label, commit)
    return dict(harness=harness, report=report, stimulus=stimulus, delay_of=delay_of,
                windows=windows, delivered=delivered, decoded=decoded, stats=stats,
                base=base, first_seq=first_seq, ant_en=ant_en)


def note_timing(run, label, located):
    base = run["base"]
    lines = [f"{(d['frame'] - base) & 0xFFFF}.{d['sym']}:{o}/{d['move']}"
             for _, (d, o, _) in sorted(located.items())]
    run["report"].note(f"{label}window start from the body (frame.symbol:offset/move): "
                       + " ".join(lines[:24]))


def note_reports(run, label, count=16):
    """Reports from the first region on: frame.symbol, move, timing, spread, flags."""
    if run["base"] is None:
        return
    first = run["first_seq"]
    lines = [f"{(r['frame'] - run['base']) & 0xFFFF}.{r['sym']}:{r['move']}/{r['timing']}/"
             f"{r['spread']}/{r['flags']:02x}{'' if r['demod'] else '-'}"
             for r in run["decoded"] if ((r["seq"] - first) & 0xFFFF) < count]
    run["report"].note(f"{label}reports (frame.symbol:move/timing/spread/flags, - not "
                       "demodulated): " + " ".join(lines))


def move_steps(decoded, after_seq, until_seq):
    return sum(r["move"] for r in decoded
               if 0 < ((r["seq"] - after_seq) & 0xFFFF) <= ((until_seq - after_seq) & 0xFFFF))


# -----------------------------------------------------------------------------
# Lock step back of L or more on a data symbol
# -----------------------------------------------------------------------------


@cocotb.test()
async def lock_step_back_data_symbol(dut):
    """K 1, first estimate 24 samples early against L 16: frames whole or counted skipped."""
    cfg = Config(n=256, l=16, b=8, d=12, bits=4, k=1)
    configs = [cfg] * 6
    step = 24
    num_ant = int(dut.NUM_ANT.value)
    paths = scenario.flat_gains(np.random.default_rng(301), num_ant)
    run = await jump_run(dut, configs, paths, late_lock(2 * step), "")
    note_reports(run, "")
    report, decoded, windows, base = run["report"], run["decoded"], run["windows"], run["base"]
    stats = run["stats"]
    report.check(stats["LOCK_ACQ"] == 1 and stats["LOCK_LOST"] == 0,
                 f"lock acquired {stats['LOCK_ACQ']} times, lost {stats['LOCK_LOST']} times")
    if base is None:
        report.done()
    pre1 = next((r for r in decoded if ((r["frame"] - base) & 0xFFFF, r["sym"]) == (1, 0)), None)
    pre3 = next((r for r in decoded if ((r["frame"] - base) & 0xFFFF, r["sym"]) == (3, 0)), None)
    if report.check(pre1 is not None and pre3 is not None, "no report of frames 1 and 3"):
        # the whole step back is taken between the two preambles
        step = move_steps(decoded, pre1["seq"], pre3["seq"])
        report.note(f"moves after frame 1's preamble up to frame 3's: {step}")
        report.check(step <= -cfg.l, f"the schedule moved by {step} after frame 1's preamble, "
                                     f"so the step back of {step} was not reached")
    located = window_starts(run["stimulus"], windows, base, run["delay_of"])
    note_timing(run, "", located)
    check_frames_whole(report, decoded, windows, base, configs, stats)
    judge_decisions(report, run["stimulus"], windows, run["delivered"], base,
                    set(range(2, len(configs))), run["ant_en"])
    report.done()


# -----------------------------------------------------------------------------
# Lock step at the acquisition bound with a change of N at the next preamble
# -----------------------------------------------------------------------------


async def step_new_n_case(dut, cfg, new, jump, label):
    step = cfg.n // 32 + 8 + cfg.b // 2
    configs = [cfg] + [new] * 3
    num_ant = int(dut.NUM_ANT.value)
    paths = scenario.flat_gains(np.random.default_rng(cfg.n + 7), num_ant)
    run = await jump_run(dut, configs, paths, late_lock(jump), label, commit=(new, 1))
    late = acquisition_late(run["stimulus"], cfg)
    run["report"].note(f"{label}acquisition late by {late} in the model, step {step} sought")
    run["report"].check(late is not None and step - cfg.b // 2 <= late <= step + cfg.b // 2,
                        f"{label}the model times the lock preamble late by {late}, not about "
                        f"the step of {step}")
    note_reports(run, label)
    report, decoded, windows, base = run["report"], run["decoded"], run["windows"], run["base"]
    stats = run["stats"]
    check_stats(report, stats, frame_skip=stats["FRAME_SKIP"])
    report.check(stats["CFG_LATE"] == 0 and stats["PRE_MISS"] == 0,
                 f"{label}{stats['CFG_LATE']} late commits, {stats['PRE_MISS']} missed preambles")
    if base is None:
        return report.failures
    located = window_starts(run["stimulus"], windows, base, run["delay_of"], reach=2 * step)
    note_timing(run, label, located)
    # the schedule before the step, which is taken two symbols after the
    # first region, where a tracking-only window shows it
    train = [(d, o) for seq, (d, o, _) in located.items()
             if scenario.is_train(d) and ((seq - run["first_seq"]) & 0xFFFF) < 2]
    if train:
        d, o = train[-1]
        timing = next((r["timing"] for r in decoded if r["seq"] == d["seq"]), None)
        late = None if timing is None else o + cfg.l - timing
        report.note(f"{label}schedule late by {late} before the lock step")
        report.check(late is not None and late >= step - cfg.b // 2,
                     f"{label}schedule late by {late} before the lock step, not the bound of "
                     f"{step - cfg.b // 2} plus B/2")
    outside = [((d["frame"] - base) & 0xFFFF, d["sym"], o) for d, o, _ in located.values()
               if ((d["frame"] - base) & 0xFFFF) >= 1 and not scenario.is_train(d)
               and not -(8 * d["l_code"]) <= o <= 0]
    report.check(not outside, f"{label}{len(outside)} windows outside the prefix, first "
                              f"(frame, symbol, offset) {outside[:3]}")
    # A step above STEP_MAX leaves frame 1 to the tracking-only windows, so
    # demodulation may start at frame 2.
    skipped = check_frames_whole(report, decoded, windows, base, configs, stats, label)
    report.check(not set(skipped) - {1} and 2 not in skipped,
                 f"{label}frames {skipped} not demodulated after the lock frame")
    wrong_n = [((d["frame"] - base) & 0xFFFF, d["sym"]) for d, _ in scenario.demodulated(windows)
               if ((d["frame"] - base) & 0xFFFF) >= 1 and d["n_code"] != new.n_code]
    report.check(not wrong_n, f"{label}windows of frames after the commit at the old N: "
                              f"{wrong_n[:3]}")
    judge_decisions(report, run["stimulus"], windows, run["delivered"], base,
                    set(range(1, len(configs))), run["ant_en"], label)
    return report.failures


@cocotb.test()
async def lock_step_early_new_n(dut):
    """Step N/32 + 8 + B/2 early onto a preamble that changes N: issued ahead, symbols right."""
    # At N 1,024 the prefix leaves a tracking-only window that shows the
    # step. The jumps give the step in the acquisition model.
    cases = [(Config(n=1024, l=128, b=16, d=12, bits=4, k=2),
              Config(n=512, l=64, b=16, d=12, bits=4, k=2), 176)]
    if int(dut.LOG2_NMAX.value) >= 12:
        cases.append((Config(n=4096, l=32, b=16, d=12, bits=4, k=2),
                       Config(n=1024, l=32, b=16, d=12, bits=4, k=2), 624))
    failures = []
    for cfg, new, jump in cases:
        failures += await step_new_n_case(dut, cfg, new, jump, f"N{cfg.n} to N{new.n}: ")
    scenario.finish(failures)


# -----------------------------------------------------------------------------
# Step part of STEP_MAX with an offset change
# -----------------------------------------------------------------------------


def check_moves(report, decoded, located, base, cfg, label=""):
    """Reported moves against the window starts found in the samples.

    Window starts are N + L plus the move apart, so the moves from one
    located window to the next, the symbols between them included, add up
    to the change of start beyond the spacing. Returns the pairs compared.
    """
    by_seq = {r["seq"]: r for r in decoded}
    pairs = 0
    for seq, (desc, _, start) in sorted(located.items()):
        back = next((k for k in range(1, 5) if (seq - k) & 0xFFFF in located), None)
        if back is None:
            continue
        moves = [by_seq.get((seq - k) & 0xFFFF) for k in range(back)]
        if None in moves:
            continue
        change = start - located[(seq - back) & 0xFFFF][2] - back * (cfg.n + cfg.l)
        total = sum(r["move"] for r in moves)
        if abs(total) > 2 or change != total:
            report.note(f"{label}seq {seq} (frame {(desc['frame'] - base) & 0xFFFF} symbol "
                        f"{desc['sym']}): moves {[r['move'] for r in moves][::-1]} since the "
                        f"window {back} symbols before, start moved {change}")
        report.check(change == total, f"{label}seq {seq}: moves add up to {total} since the "
                                      f"window {back} symbols before, start moved {change}")
        pairs += 1
    return pairs


@cocotb.test()
async def lock_step_part_offset_change(dut):
    """Step part of 120 with the window offset rising: exact moves, decisions right."""
    cfg = Config(n=2048, l=256, b=16, d=12, bits=4, k=2)
    configs = [cfg] * 4
    jump = 128
    backoff = 128
    num_ant = int(dut.NUM_ANT.value)
    rng = np.random.default_rng(303)
    # An echo at the backoff point raises the guard above it once the first
    # estimate has measured it, so the offset grows at the first step part.
    paths = []
    for _ in range(num_ant):
        phases = np.exp(2j * np.pi * rng.uniform(size=2))
        paths.append(channel.Multipath(np.array([0, backoff]), np.array([0.8, 0.6]) * phases))
    run = await jump_run(dut, configs, paths, jump_after_lock(jump), "",
                         writes=[("WIN_BACKOFF", backoff)])
    note_reports(run, "")
    report, decoded, windows, base = run["report"], run["decoded"], run["windows"], run["base"]
    stats = run["stats"]
    check_stats(report, stats, frame_skip=stats["FRAME_SKIP"])
    if base is None:
        report.done()
    located = window_starts(run["stimulus"], windows, base, run["delay_of"], reach=jump + 64)
    note_timing(run, "", located)
    parts = [(r["seq"], r["move"], r["timing"]) for r in decoded if r["move"] > 127]
    report.note(f"moves above 127 (seq, move, offset): {parts}")
    report.check(bool(parts), "no move above 127, so the case of a step part of 120 with an "
                              "offset change was not reached")
    report.check(check_moves(report, decoded, located, base, cfg) > 0,
                 "no two located windows to compare the moves with")
    spanned = [seq for seq, _, _ in parts
               if any(0 <= ((later - seq) & 0xFFFF) < 4 for later in located)
               and any(0 < ((seq - earlier) & 0xFFFF) <= 4 for earlier in located)]
    report.check(spanned == [seq for seq, _, _ in parts],
                 f"the step parts {parts} are not between two located windows")
    check_frames_whole(report, decoded, windows, base, configs, stats)
    judge_decisions(report, run["stimulus"], windows, run["delivered"], base,
                    set(range(1, len(configs))), run["ant_en"])
    report.done()


# -----------------------------------------------------------------------------
# First windows after a late first estimate
# -----------------------------------------------------------------------------


@cocotb.test()
async def first_windows_before_decision(dut):
    """N 1,024, L 256, 20 dB, test channel: no window from the step on starts past the prefix."""
    cfg = Config(n=1024, l=256, b=16, d=12, bits=4, k=4)
    configs = [cfg] * 3
    num_ant = int(dut.NUM_ANT.value)
    failures = []
    for seed in (304, 305, 306):
        label = f"channel {seed}: "
        paths = scenario.test_paths(np.random.default_rng(seed), num_ant)
        run = await jump_run(dut, configs, paths, [(0, 0, 0, 0)], label, snr=20.0)
        note_reports(run, label)
        report, windows, base = run["report"], run["windows"], run["base"]
        check_stats(report, run["stats"])
        if base is None:
            failures += report.failures
            continue
        # The step is taken two symbols after the first region, the first
        # decision comes from the estimate M - 1 symbols after the step and
        # acts two symbols later. The windows before the step are placed from
        # the acquisition timing alone and are only shown.
        first = run["first_seq"]
        decision = 2 + HDL["RV_SBC_AVG"] - 1 + 2
        located = window_starts(run["stimulus"], windows, base, run["delay_of"])
        note_timing(run, label, located)
        before = [o for seq, (_, o, _) in located.items() if ((seq - first) & 0xFFFF) < 2]
        placed = [(seq, d, o) for seq, (d, o, _) in located.items()
                  if 2 <= ((seq - first) & 0xFFFF) < decision]
        report.note(f"{label}windows from the acquisition timing at {before}, from the step "
                    f"to the first decision at {[o for _, _, o in placed]} from the body")
        report.check(bool(placed), f"{label}no window between the step and the first decision")
        past = [((d["frame"] - base) & 0xFFFF, d["sym"], o) for _, d, o in placed if o > 0]
        report.check(not past, f"{label}{len(past)} windows before the first tracking decision "
                               f"start past the prefix end, (frame, symbol, samples past) {past}")
        judge_decisions(report, run["stimulus"], windows, run["delivered"], base,
                        set(range(1, len(configs))), run["ant_en"], label)
        failures += report.failures
    scenario.finish(failures)


# -----------------------------------------------------------------------------
# K 1 on a dispersive channel at every N
# -----------------------------------------------------------------------------


def float_evm_by_frame(report, stimulus, windows, base, ant_en, equal=False):
    """EVM of the float chain against the transmitted points, per frame."""
    weights = None if equal else {m.seq: m.weights for m in report.model_symbols}
    real = [(d, x) for d, x in windows if ((d["frame"] - base) & 0xFFFF) < len(stimulus.configs)]
    zs = rx_float.WindowReceiver(ant_en, HDL["RV_CE_TF_SHIFT"]).run(real, weights)
    tx_by_key = {(s.frame, s.index): s for s in stimulus.symbols}
    per_frame = {}
    for desc, _ in real:
        sym = tx_by_key.get(((desc["frame"] - base) & 0xFFFF, desc["sym"]))
        if desc["sym"] == 0 or sym is None or desc["seq"] not in zs:
            continue
        z = zs[desc["seq"]]
        if z.size == sym.points.size:
            per_frame.setdefault(sym.frame, ([], []))
            per_frame[sym.frame][0].append(z)
            per_frame[sym.frame][1].append(sym.points)
    return {f: rx_float.evm_db(np.concatenate(m), np.concatenate(p))
            for f, (m, p) in per_frame.items()}


@cocotb.test()
async def k1_dispersive_every_n(dut):
    """K 1, echo at B: every demodulated window ISI-free, the first frame as good as the next."""
    nmax = 1 << int(dut.LOG2_NMAX.value)
    failures = []
    for n in tx.N_VALUES:
        if n > nmax:
            continue
        harness = await start(dut)
        report = Report(dut._log)
        label = f"N{n}: "
        cfg = Config(n=n, l=n // 8, b=16, d=12, bits=4, k=1)
        num_ant = harness.num_ant
        ant_en = (1 << num_ant) - 1
        rng = np.random.default_rng(n + 41)
        echo = cfg.b
        paths = []
        for _ in range(num_ant):
            phases = np.exp(2j * np.pi * rng.uniform(size=2))
            paths.append(channel.Multipath(np.array([0, echo]), np.array([0.85, 0.5]) * phases))
        configs = [cfg] * 5
        stimulus = scenario.build(configs, num_ant, list(range(num_ant)), paths=paths,
                                  seed=n + 41)
        settings = await setup(harness, cfg, ant_en)
        stats = await play(harness, stimulus)
        windows, delivered, _ = collect(harness, report)
        # With K 1 the preamble after the first region is issued before the
        # lock step, so its frame is skipped with the lock frame.
        check_stats(report, stats, frame_skip=2)
        scenario.compare_chain(report, windows, delivered, settings, label)
        decoded = scenario.check_reports(report, harness.reports(), windows, label)
        base, _ = lock_base(report, decoded, label)
        if base is not None:
            check_frames_whole(report, decoded, windows, base, configs, stats, label)
            located = scenario.window_offsets(stimulus, windows, base)
            bad = [((d["frame"] - base) & 0xFFFF, d["sym"], o) for d, o in located
                   if not -(cfg.l - echo) <= o <= 0]
            report.note(f"{label}window starts from the body: "
                        f"{[((d['frame'] - base) & 0xFFFF, d['sym'], o) for d, o in located]}")
            report.check(bool(located), f"{label}no window located")
            report.check(not bad, f"{label}{len(bad)} windows outside the ISI-free region "
                                  f"[{echo - cfg.l}, 0] from the body, first {bad[:3]}")
            judge_decisions(report, stimulus, windows, delivered, base, {1, 2, 3, 4}, ant_en,
                            label)
            # the first demodulated frame against the frames after it
            evms = float_evm_by_frame(report, stimulus, windows, base, ant_en)
            report.note(f"{label}float chain EVM per frame: "
                        + ", ".join(f"{f}: {e:.1f} dB" for f, e in sorted(evms.items())))
            # On a noiseless link the estimator's weights follow quantization
            # noise, so the figure with equal weights shows what they cost.
            equal = float_evm_by_frame(report, stimulus, windows, base, ant_en, equal=True)
            report.note(f"{label}float chain EVM per frame with equal weights: "
                        + ", ".join(f"{f}: {e:.1f} dB" for f, e in sorted(equal.items())))
            if report.check(len(evms) >= 2, f"{label}EVM of fewer than two frames"):
                first = min(evms)
                later = max(e for f, e in evms.items() if f != first)
                report.check(evms[first] <= later + 3.0,
                             f"{label}frame {first} EVM {evms[first]:.1f} dB against "
                             f"{later:.1f} dB later: its preamble window holds ISI")
        failures += report.failures
    scenario.finish(failures)


# -----------------------------------------------------------------------------
# Reported delay spread against D_ref at three SNRs
# -----------------------------------------------------------------------------


@cocotb.test()
async def delay_spread_shares(dut):
    """Test channel at 5, 15, 30 dB, default programming: no spread below D_ref at 30 dB."""
    cfg = Config(n=1024, l=256, b=16, d=12, bits=4, k=8)
    rng = np.random.default_rng(306)
    path = scenario.test_paths(rng, 1)[0]
    d_ref = path.residual_delay(10 ** -1.3)
    failures = []
    for snr in (5.0, 15.0, 30.0):
        harness = await start(dut)
        report = Report(dut._log)
        label = f"{snr:.0f} dB: "
        stimulus = scenario.build([cfg] * 4, harness.num_ant, [0], paths=[path], snr=snr,
                                  seed=306)
        settings = await setup(harness, cfg, 1)
        stats = await play(harness, stimulus)
        windows, delivered, _ = collect(harness, report)
        report.note(f"{label}statistics at the end of the frames: {stats}")
        scenario.compare_chain(report, windows, delivered, settings, label)
        decoded = scenario.check_reports(report, harness.reports(), windows, label)
        base, _ = lock_base(report, decoded, label)
        if base is None:
            failures += report.failures
            continue
        # frames 2 and 3, once the average of M symbols holds only tracked ones
        abort = 1 << HDL["FLAG_ABORT"]
        spreads = [r["spread"] for r in decoded
                   if ((r["frame"] - base) & 0xFFFF) in (2, 3) and r["demod"]
                   and not r["flags"] & abort]
        below = sum(d < d_ref for d in spreads)
        inside = sum(d_ref <= d <= d_ref + cfg.b for d in spreads)
        share = (lambda c: 100.0 * c / len(spreads)) if spreads else (lambda c: 0.0)
        report.note(f"{label}D_ref {d_ref}, largest path {path.max_delay}: {len(spreads)} "
                    f"spreads, {share(below):.1f} % below D_ref, {share(inside):.1f} % in "
                    f"[D_ref, D_ref + B], values {sorted(set(spreads))}")
        report.check(len(spreads) >= 2 * cfg.k, f"{label}only {len(spreads)} spreads judged")
        if snr >= 30.0:
            report.check(below == 0, f"{label}{below} of {len(spreads)} spreads below D_ref "
                                     f"{d_ref}")
        failures += report.failures
    scenario.finish(failures)


# -----------------------------------------------------------------------------
# Acquisition at 5 dB, N 1,024, L 256
# -----------------------------------------------------------------------------


@cocotb.test()
async def acquisition_isi_free_5db(dut):
    """Lock at 5 dB, N 1,024, L 256: every window in the ISI-free region (long-run seed)."""
    # the seed of this case in the long selection of acquisition_from_search
    failures = await acquisition_case(dut, Config(n=1024, l=256, b=8, k=6), 5.0, 36)
    scenario.finish(failures)


# -----------------------------------------------------------------------------
# Window spacing at a step onto a preamble with a new prefix
# -----------------------------------------------------------------------------


WIN_GAP = 7


def check_spacing(report, windows, located, base, frames, label=""):
    """Consecutive windows, tracking-only ones included, start N_prev + WIN_GAP apart.

    Windows placed in the silence after the frames are not located and left out.
    """
    starts = sorted((start, d) for _, (d, _, start) in located.items())
    real = [d for d, _ in windows if ((d["frame"] - base) & 0xFFFF) < frames]
    if not report.check(len(starts) == len(real),
                        f"{label}{len(real) - len(starts)} windows of the frames not located"):
        return
    close = [(((a["frame"] - base) & 0xFFFF, a["sym"]), ((b["frame"] - base) & 0xFFFF, b["sym"]),
              second - first) for (first, a), (second, b) in zip(starts, starts[1:])
             if second - first < (256 << a["n_code"]) + WIN_GAP]
    report.check(not close, f"{label}windows closer than N + {WIN_GAP}: (previous, next, spacing) "
                            f"{close[:3]}")


@cocotb.test()
async def tracking_window_spacing_new_l(dut):
    """Step of -48 onto a preamble whose prefix falls from 256 to 16: no window overlap."""
    cfg = Config(n=1024, l=256, b=16, d=12, bits=4, k=2)
    new = cfg.with_changes(l=16)
    configs = [cfg] + [new] * 3
    num_ant = int(dut.NUM_ANT.value)
    paths = scenario.flat_gains(np.random.default_rng(cfg.n + 11), num_ant)
    # a jump of 176 gives a lock preamble 50 late in the acquisition model
    run = await jump_run(dut, configs, paths, late_lock(176), "", commit=(new, 1))
    note_reports(run, "")
    report, decoded, windows, base = run["report"], run["decoded"], run["windows"], run["base"]
    stats = run["stats"]
    late = acquisition_late(run["stimulus"], cfg)
    report.note(f"acquisition late by {late} in the model")
    report.check(late is not None and 40 <= late <= 56,
                 f"the model times the lock preamble late by {late}, not about 48")
    check_stats(report, stats, frame_skip=stats["FRAME_SKIP"])
    if base is None:
        report.done()
    located = window_starts(run["stimulus"], windows, base, run["delay_of"], reach=192)
    note_timing(run, "", located)
    check_spacing(report, windows, located, base, len(configs))
    check_frames_whole(report, decoded, windows, base, configs, stats)
    judge_decisions(report, run["stimulus"], windows, run["delivered"], base,
                    set(range(1, len(configs))), run["ant_en"])
    report.done()


# -----------------------------------------------------------------------------
# Lock at N 4,096 with K 1 and N 256 committed for the next frame
# -----------------------------------------------------------------------------


@cocotb.test()
async def first_region_then_short_n(dut):
    """K 1, lock at N 4,096, N 256 L 8 from the next frame: every symbol reported in order."""
    cfg = Config(n=4096, l=512, b=8, d=12, bits=4, k=1)
    new = Config(n=256, l=8, b=8, d=12, bits=4, k=1)
    configs = [cfg] + [new] * 8
    num_ant = int(dut.NUM_ANT.value)
    if int(dut.LOG2_NMAX.value) < 12:
        cfg = cfg.with_changes(n=2048, l=256)
        configs = [cfg] + [new] * 8
    paths = scenario.flat_gains(np.random.default_rng(cfg.n + 12), num_ant)
    run = await jump_run(dut, configs, paths, [(0, 0, 0, 0)], "", commit=(new, 1))
    note_reports(run, "", count=24)
    report, decoded, windows, base = run["report"], run["decoded"], run["windows"], run["base"]
    stats = run["stats"]
    check_stats(report, stats, frame_skip=2)
    if base is None:
        report.done()
    # one report per issued symbol from the first region on, none missing
    seqs = sorted((r["seq"] - run["first_seq"]) & 0xFFFF for r in decoded
                  if not r["flags"] & (1 << HDL["FLAG_ABORT"]))
    gaps = sorted(set(range(seqs[-1] + 1)) - set(seqs)) if seqs else []
    report.note(f"{len(seqs)} reports from the first region on")
    report.check(bool(seqs) and not gaps, f"symbols issued without a report, first offsets "
                                          f"from the first region {gaps[:5]}")
    last = max((((r["frame"] - base) & 0xFFFF) for r in decoded), default=0)
    report.check(last >= len(configs) - 1, f"reports stop at frame {last} of {len(configs) - 1}")
    check_frames_whole(report, decoded, windows, base, configs, stats)
    judge_decisions(report, run["stimulus"], windows, run["delivered"], base,
                    set(range(2, len(configs))), run["ant_en"])
    report.done()


# -----------------------------------------------------------------------------
# Lock step beyond STEP_MAX at N 4,096 under sampling drift
# -----------------------------------------------------------------------------


@cocotb.test()
async def split_step_seed_n4096(dut):
    """N 4,096, L 1,024, 5 ppm, lock step of about 136 either way, K 1 and 3: decisions exact."""
    if int(dut.LOG2_NMAX.value) < 12:
        return
    failures = []
    for k in (1, 3):
        cfg = Config(n=4096, l=1024, b=16, d=12, bits=4, k=k)
        configs = [cfg] * (6 if k == 1 else 4)
        paths = scenario.flat_gains(np.random.default_rng(cfg.n + k), int(dut.NUM_ANT.value))
        # In the acquisition model a jump of 16 after the preamble repeats its
        # last samples and times it about 150 early, and a jump of 576 at its
        # end cuts it and times it about 140 late.
        for changes, sign in ((jump_after_lock(16), -1), (late_lock(576), 1)):
            label = f"K{k} {'late' if sign > 0 else 'early'}: "
            run = await jump_run(dut, configs, paths, changes, label, drift=5e-6)
            note_reports(run, label)
            report, windows, base = run["report"], run["windows"], run["base"]
            late = acquisition_late(run["stimulus"], cfg)
            report.note(f"{label}acquisition late by {late} in the model")
            report.check(late is not None and 120 < sign * late <= 184,
                         f"{label}the model times the lock preamble late by {late}")
            # The step lies within STEP_MAX, so the symbol two after the
            # first region takes it whole. With K 3 that is the last data
            # symbol of the lock frame, and frame 1 is demodulated. With K 1
            # the preamble of frame 1 follows the first region and is issued
            # before its estimate, so frame 2 is the first demodulated.
            check_stats(report, run["stats"], frame_skip=2 if k == 1 else 1)
            if base is not None:
                check_frames_whole(report, run["decoded"], windows, base, configs,
                                   run["stats"], label)
                judge_decisions(report, run["stimulus"], windows, run["delivered"], base,
                                set(range(1, len(configs))), run["ant_en"], label)
            failures += report.failures
    scenario.finish(failures)


# -----------------------------------------------------------------------------
# Seed record across a data symbol issued without a window
# -----------------------------------------------------------------------------

STEP_MAX = 256


def float_chain_errors(stimulus, windows, base, ant_en, weights, frames, void_on_gap):
    """Wrong decisions and decisions of the float chain in the given frames.

    With void_on_gap the pilots recorded from a tracking-only window are
    dropped as soon as a window does not carry the sequence number after the
    previous window's, so the next preamble takes no seed from them.
    """
    receiver = rx_float.WindowReceiver(ant_en, HDL["RV_CE_TF_SHIFT"])
    values = {}
    last = None
    for desc, samples in real_windows(stimulus, windows, base):
        if void_on_gap and last is not None and desc["seq"] != (last + 1) & 0xFFFF:
            receiver.grid.record = None
        values.update(receiver.run([(desc, samples)], weights))
        last = desc["seq"]
    tx_by_key = {(s.frame, s.index): s for s in stimulus.symbols}
    wrong = total = 0
    for desc, _ in windows:
        frame = (desc["frame"] - base) & 0xFFFF
        sym = tx_by_key.get((frame, desc["sym"]))
        if frame not in frames or desc["sym"] == 0 or sym is None or desc["seq"] not in values:
            continue
        if values[desc["seq"]].size * sym.cfg.bits != sym.bits.size:
            continue
        llr = rx_float.maxlog_llr(values[desc["seq"]], 1.0, sym.cfg.bits)
        wrong += np.count_nonzero(rx_float.hard_bits(llr) != sym.bits)
        total += sym.bits.size
    return wrong, total


def decision_errors(stimulus, windows, delivered, base, frames):
    """Wrong, zero and all soft bits delivered for the data symbols of the frames."""
    tx_by_key = {(s.frame, s.index): s for s in stimulus.symbols}
    data = {d["seq"]: d for d, _ in scenario.demodulated(windows)
            if d["sym"] and ((d["frame"] - base) & 0xFFFF) in frames}
    wrong = zeros = total = 0
    for out in delivered:
        desc = data.get(out.seq)
        if desc is None or any(u["abort"] for u in out.users):
            continue
        sym = tx_by_key[((desc["frame"] - base) & 0xFFFF, desc["sym"])]
        llr = np.array([scenario.llr_values(b.data, sym.cfg.bits) for b in out.beats]).reshape(-1)
        if llr.size != sym.bits.size:
            continue
        wrong += np.count_nonzero(((llr < 0) & (sym.bits == 0)) | ((llr > 0) & (sym.bits == 1)))
        zeros += np.count_nonzero(llr == 0)
        total += llr.size
    return wrong, zeros, total


async def seed_gap_case(dut, cfg, changes, step, label):
    configs = [cfg] * 4
    paths = scenario.flat_gains(np.random.default_rng(cfg.n + 31), int(dut.NUM_ANT.value))
    run = await jump_run(dut, configs, paths, changes, label)
    note_reports(run, label)
    report, decoded, windows, base = run["report"], run["decoded"], run["windows"], run["base"]
    late = acquisition_late(run["stimulus"], cfg)
    first = next(s for s in run["stimulus"].symbols if (s.frame, s.index) == (0, 1))
    model_step = None if late is None else run["delay_of"](first) - late
    report.note(f"{label}acquisition late by {late} in the model, step {model_step}")
    report.check(model_step is not None and abs(model_step - step) <= 12,
                 f"{label}the model gives a step of {model_step}, not about {step}")
    # The preamble of frame 1 takes the rest of the step at its report and
    # completes it, so only the lock frame is skipped.
    check_stats(report, run["stats"], frame_skip=1)
    if base is None:
        return report.failures

    # record, unwindowed symbol with a step part, seeding preamble
    train = [d for d, _ in windows if scenario.is_train(d)
             and not d["flags"] & (1 << HDL["FLAG_ABORT"])]
    preamble = next((d for d, _ in scenario.demodulated(windows) if d["sym"] == 0), None)
    if not report.check(bool(train) and preamble is not None,
                        f"{label}no tracking-only window or no demodulated preamble"):
        return report.failures
    record = [d for d in train if 0 < ((preamble["seq"] - d["seq"]) & 0xFFFF) < 0x8000][-1:]
    if not report.check(bool(record), f"{label}no tracking-only window before the first "
                                      f"demodulated preamble"):
        return report.failures
    record = record[0]
    distance = (record["k"] + 1 - record["sym"]) & 0xFF
    report.check(distance in (1, 2, 4) and (record["seq"] + distance) & 0xFFFF == preamble["seq"],
                 f"{label}the record of seq {record['seq']} (distance {distance}) is not for the "
                 f"preamble of seq {preamble['seq']}")
    windowed = {d["seq"] for d, _ in windows}
    between = [r for r in decoded
               if 0 < ((r["seq"] - record["seq"]) & 0xFFFF) < ((preamble["seq"] - record["seq"])
                                                                & 0xFFFF)]
    report.note(f"{label}record seq {record['seq']}, preamble seq {preamble['seq']}, between "
                f"(seq, symbol, move, windowed) "
                f"{[(r['seq'], r['sym'], r['move'], r['seq'] in windowed) for r in between]}")
    parts = [r for r in between
             if r["sym"] and r["seq"] not in windowed and abs(r["move"]) >= STEP_MAX]
    report.check(bool(parts), f"{label}no data symbol without a window and with a step part of "
                              f"{STEP_MAX} between the record and its preamble")

    # the first demodulated frame against the float chain with the record void
    frame = (preamble["frame"] - base) & 0xFFFF
    weights = {m.seq: m.weights for m in report.model_symbols}
    voided, total = float_chain_errors(run["stimulus"], windows, base, run["ant_en"], weights,
                                       {frame}, True)
    seeded, _ = float_chain_errors(run["stimulus"], windows, base, run["ant_en"], weights,
                                   {frame}, False)
    wrong, zeros, delivered = decision_errors(run["stimulus"], windows, run["delivered"], base,
                                              {frame})
    report.note(f"{label}frame {frame}: {wrong} of {delivered} decisions wrong, {zeros} zero; "
                f"float chain {voided} of {total} with the record void, {seeded} with it used")
    allow = 0 if voided == 0 else voided + FLOAT_MARGIN * delivered
    report.check(delivered > 0 and delivered == total,
                 f"{label}{delivered} decisions delivered in frame {frame} for {total}")
    report.check(wrong <= allow, f"{label}{wrong} of {delivered} decisions wrong in frame "
                                 f"{frame}, float chain with the record void {voided}")
    if voided == 0:
        report.check(zeros == 0, f"{label}{zeros} soft bits zero in frame {frame}")
    return report.failures


@cocotb.test()
async def seed_gap_split_step(dut):
    """K 3, step split beyond STEP_MAX: no seed across the unwindowed step symbol."""
    # The jumps give steps of about 271 early and 282 late at N 4,096 and 284
    # late at N 2,048 in the acquisition model. At N 2,048 the first region
    # reaches no step beyond STEP_MAX early.
    cases = [(Config(n=2048, l=512, b=16, d=12, bits=10, k=3), late_lock(700), -284)]
    if int(dut.LOG2_NMAX.value) >= 12:
        cfg = Config(n=4096, l=1024, b=16, d=12, bits=10, k=3)
        cases = [(cfg, jump_after_lock(136), 271), (cfg, late_lock(840), -282)]
    failures = []
    for cfg, changes, step in cases:
        label = f"N{cfg.n} step {step}: "
        failures += await seed_gap_case(dut, cfg, changes, step, label)
    scenario.finish(failures)


# -----------------------------------------------------------------------------
# Step part deferred past a symbol whose issue time has passed
# -----------------------------------------------------------------------------


def step_parts(decoded, first_seq, count):
    """(report, step part) of each symbol after the first region.

    The move field is the step part plus the change of window offset from
    the previous issued symbol, and every report carries its offset.
    """
    by_seq = {r["seq"]: r for r in decoded}
    parts = []
    for offset in range(1, count):
        this = by_seq.get((first_seq + offset) & 0xFFFF)
        previous = by_seq.get((first_seq + offset - 1) & 0xFFFF)
        if this is None or previous is None:
            break
        parts.append((this, this["move"] - (this["timing"] - previous["timing"])))
    return parts


def frame_symbol(record, base):
    return ((record["frame"] - base) & 0xFFFF, record["sym"])


@cocotb.test()
async def step_part_deferred(dut):
    """K 1, N 1,024 to 256: a step of about -117 passes data symbol 1 of frame 1."""
    # With the first region at data symbol 1 of the lock frame, its estimate
    # arrives 2B + N/16 + c groups after the prefix start of frame 1's
    # preamble, c being the correlator latency. Frame 1's data symbol 1 is
    # issued 256 + 16 - 72 groups after that prefix start, so a part below
    # 2B + N/16 - 200 = -104 has passed its issue time whatever c.
    cfg = Config(n=1024, l=256, b=16, d=12, bits=4, k=1)
    new = Config(n=256, l=16, b=16, d=12, bits=4, k=1)
    configs = [cfg] + [new] * 5
    paths = scenario.flat_gains(np.random.default_rng(cfg.n + 32), int(dut.NUM_ANT.value))
    # a jump of 320 gives a lock preamble 117 late in the acquisition model
    run = await jump_run(dut, configs, paths, late_lock(320), "", commit=(new, 1))
    note_reports(run, "")
    report, decoded, windows, base = run["report"], run["decoded"], run["windows"], run["base"]
    stats = run["stats"]
    late = acquisition_late(run["stimulus"], cfg)
    report.note(f"acquisition late by {late} in the model")
    report.check(late is not None and 110 <= late <= 124,
                 f"the model times the lock preamble late by {late}, not about 117")
    # the lock frame, and frame 1 whose preamble comes before the first estimate
    check_stats(report, stats, frame_skip=2)
    report.check(stats["CFG_LATE"] == 0, f"{stats['CFG_LATE']} late commits")
    if base is None:
        report.done()

    parts = step_parts(decoded, run["first_seq"], 6)
    report.note("step parts (frame.symbol:part): "
                + " ".join(f"{f}.{j}:{p}" for (f, j), p in
                           ((frame_symbol(r, base), p) for r, p in parts)))
    order = [frame_symbol(r, base) for r, _ in parts[:3]]
    if report.check(order == [(1, 0), (1, 1), (2, 0)],
                    f"symbols after the first region {order}, not frame 1 and the preamble "
                    f"of frame 2"):
        step = sum(p for _, p in parts)
        report.check(-128 <= step < -104, f"step {step}, so no part below -104 was reached")
        report.check([p for _, p in parts[:3]] == [0, 0, step],
                     f"parts {[p for _, p in parts[:3]]}: the step of {step} is not taken whole "
                     f"by the preamble of frame 2")
        report.check(all(p == 0 for _, p in parts[3:]), "a part after the preamble of frame 2")

    # With L below 3B/2 the first estimate, less than B late, may leave the
    # windows past the prefix end until the decisions move them back.
    located = window_starts(run["stimulus"], windows, base, run["delay_of"])
    note_timing(run, "", located)
    outside = [(frame_symbol(d, base), o) for d, o, _ in located.values()
               if not scenario.is_train(d) and not -new.l <= o < new.b]
    report.check(not outside, f"{len(outside)} windows outside the prefix or B past it, first "
                              f"(frame.symbol, offset) {outside[:3]}")
    skipped = check_frames_whole(report, decoded, windows, base, configs, stats)
    report.check(skipped == [1], f"frames {skipped} skipped after the lock frame, not frame 1")
    judge_decisions(report, run["stimulus"], windows, run["delivered"], base,
                    set(range(2, len(configs))), run["ant_en"])
    report.done()


# -----------------------------------------------------------------------------
# Wait for the lock step at a preamble two symbols after the first region
# -----------------------------------------------------------------------------


@cocotb.test()
async def step_wait_report_lead(dut):
    """K 1, N 4,096 B 32 to N 256 L 8: the preamble of frame 2 waits for the step."""
    # Frame 1's preamble is skipped for the correlation order, so the
    # preamble of frame 2 is the second symbol after the first region and
    # waits for its estimate. That estimate arrives 2(N + L) - 2B - N/16 - c
    # = 208 - c groups before the preamble's prefix start, the closest to
    # REPORT_LEAD (88) that the sizes allow.
    if int(dut.LOG2_NMAX.value) < 12:
        return
    cfg = Config(n=4096, l=512, b=32, d=12, bits=4, k=1)
    new = Config(n=256, l=8, b=8, d=12, bits=4, k=1)
    configs = [cfg] + [new] * 6
    paths = scenario.flat_gains(np.random.default_rng(cfg.n + 33), int(dut.NUM_ANT.value))
    run = await jump_run(dut, configs, paths, [(0, 0, 0, 0)], "", commit=(new, 1))
    note_reports(run, "")
    report, decoded, windows, base = run["report"], run["decoded"], run["windows"], run["base"]
    stats = run["stats"]
    check_stats(report, stats, frame_skip=2)
    report.check(stats["CFG_LATE"] == 0, f"{stats['CFG_LATE']} late commits")
    if base is None:
        report.done()

    parts = step_parts(decoded, run["first_seq"], 6)
    report.note("step parts (frame.symbol:part): "
                + " ".join(f"{f}.{j}:{p}" for (f, j), p in
                           ((frame_symbol(r, base), p) for r, p in parts)))
    order = [frame_symbol(r, base) for r, _ in parts[:2]]
    if report.check(order == [(1, 1), (2, 0)],
                    f"symbols after the first region {order}, not data symbol 1 of frame 1 "
                    f"and the preamble of frame 2"):
        report.check(parts[0][1] == 0 and all(p == 0 for _, p in parts[2:]),
                     f"parts {[p for _, p in parts]}: the step is not taken by the preamble "
                     f"of frame 2 alone")
        report.note(f"step {parts[1][1]} on the preamble of frame 2")

    # L 8 lies below 3B/2, so the windows may start up to B past the prefix end
    located = window_starts(run["stimulus"], windows, base, run["delay_of"])
    note_timing(run, "", located)
    outside = [(frame_symbol(d, base), o) for d, o, _ in located.values()
               if not scenario.is_train(d) and not -new.l <= o < new.b]
    report.check(not outside, f"{len(outside)} windows outside the prefix or B past it, first "
                              f"(frame.symbol, offset) {outside[:3]}")
    skipped = check_frames_whole(report, decoded, windows, base, configs, stats)
    report.check(skipped == [1], f"frames {skipped} skipped after the lock frame, not frame 1")
    judge_decisions(report, run["stimulus"], windows, run["delivered"], base,
                    set(range(2, len(configs))), run["ant_en"])
    report.done()
