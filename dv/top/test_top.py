# =============================================================================
# test_top.py : top-level tests of the receiver
# =============================================================================

import os
from dataclasses import dataclass

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from vzmodel import channel, rx, rx_float, tx
from vzmodel.tx import Config

import scenario
from scenario import LONG, Report
from vztop import HDL, Harness, split_symbols

CLOCK_PS = 2604


# -----------------------------------------------------------------------------
# Common steps
# -----------------------------------------------------------------------------


_clock = {}


async def start(dut):
    """Clock (once per test, as a test ends its tasks), idle inputs, reset."""
    task = _clock.get("task")
    if task is None or task.done():
        _clock["task"] = cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    harness = Harness(dut)
    harness.idle_inputs()
    await harness.reset()
    return harness


def settings_for(harness, ant_en, scale, mode):
    return rx.Settings(num_ant=harness.num_ant, log2_nmax=harness.log2_nmax, ant_en=ant_en,
                       tf_shift=HDL["RV_CE_TF_SHIFT"], noise_floor=HDL["RV_CE_NOISE_FLOOR"],
                       llr_scale=scale, symbol_mode=mode)


# DC removal shift for tests that judge every decision. It equals the reset
# value; a shift of 10 would place the high-pass corner close enough to
# subcarrier 1 at N >= 256 to turn decisions of 64-QAM and above next to DC.
DC_SHIFT_STRICT = 14


async def setup(harness, cfg, ant_en, mode=0, scale=255, dc_shift=None):
    """Parameters, an IMMEDIATE commit and the enable; waits for the set to apply."""
    if dc_shift is not None:
        await harness.write("DC_SHIFT", dc_shift)
    await harness.write("ANT_EN", ant_en)
    await harness.write("OUT_MODE", mode)
    await harness.write("LLR_SCALE", scale)
    await harness.configure(cfg, immediate=True)
    await harness.enable()
    for _ in range(64):
        status = await harness.read("CFG_STATUS")
        if not Harness.field(status, "CFG_STATUS", "PEND_VALID"):
            break
        await ClockCycles(harness.dut.clk, 64)
    assert not Harness.field(status, "CFG_STATUS", "PEND_VALID"), \
        "an IMMEDIATE commit in search was not applied within 4,096 cycles"
    return settings_for(harness, ant_en, scale, mode)


def fft_cycles(harness):
    # The last item of a window leaves the FFT 2^(LOG2_NMAX+1) - 1 + N - 1
    # groups after its first, one group per four-cycle frame. The window may
    # have started as late as the end of the input, so the wait covers three
    # times 2^LOG2_NMAX groups.
    return 4 * (3 << harness.log2_nmax)


async def drain(harness):
    """Waits out the FFT latency, then until neither stream moves."""
    dut = harness.dut
    await ClockCycles(dut.clk, fft_cycles(harness))
    last = None
    for _ in range(32):
        await ClockCycles(dut.clk, 2048)
        count = (int(dut.sb_count.value), int(dut.rp_count.value))
        if count == last and not int(dut.sb_tvalid.value) and not int(dut.rp_tvalid.value):
            return
        last = count


def frames_end(stimulus):
    return 4 * (stimulus.lead + sum(c.frame_len for c in stimulus.configs))


async def play(harness, stimulus, stats_at_end=True):
    """Plays a stimulus; returns the statistics read at the end of the frames."""
    cycles = scenario.player_files(stimulus)
    harness.new_epoch()
    harness.dut.capture_windows.value = 1
    await harness.play(cycles)
    end = frames_end(stimulus)
    while int(harness.dut.player_position.value) < end and int(harness.dut.player_busy.value):
        await ClockCycles(harness.dut.clk, 2048)
    stats = {}
    if stats_at_end:
        for event in ("OVF", "OB_DROP", "LOCK_ACQ", "LOCK_LOST", "FRAME_SKIP", "PRE_MISS",
                      "CFG_LATE", "CFG_ILLEGAL", "RP_DROP"):
            stats[event] = await harness.statistic(event)
        stats["STATUS"] = await harness.read("STATUS")
        stats["NCO_INC"] = scenario.signed(await harness.read("NCO_INC"), 32)
    await harness.wait_player(4 * len(stimulus.strobes.valid) + 8192)
    after = await harness.read("STATUS")
    harness.dut._log.info(f"after the tail: lock {Harness.field(after, 'STATUS', 'LOCK')}, "
                          f"LOP events {await harness.statistic('LOP')}, "
                          f"lock lost {await harness.statistic('LOCK_LOST')}")
    await drain(harness)
    await harness.flush()
    return stats


def collect(harness, report=None):
    """Windows, delivered symbols and an unterminated packet of the epoch.

    A window still open when the run ends means the FFT input stopped inside
    it, so the symbols before it could not drain.
    """
    windows, cut = harness.windows()
    if report is not None:
        report.check(not cut, f"{len(cut)} windows cut short or still open at the end "
                     f"(seqs {[d['seq'] for d, _ in cut]})")
    delivered, tail = split_symbols(harness.soft_bits())
    return windows, delivered, tail


async def check_counts(report, harness, windows, delivered):
    """SYM_IN, SYM_OUT and OB_DROP against the captured windows and symbols."""
    sym_in = await harness.statistic("SYM_IN")
    sym_out = await harness.statistic("SYM_OUT")
    drops = await harness.statistic("OB_DROP")
    data_in = sum(1 for d, _ in scenario.demodulated(windows) if d["sym"])
    report.check(sym_in == len(windows), f"SYM_IN {sym_in} for {len(windows)} windows")
    report.check(sym_out == len(delivered), f"SYM_OUT {sym_out} for {len(delivered)} symbols out")
    report.check(sym_out == data_in - drops,
                 f"{sym_out} symbols out for {data_in} in and {drops} drops")


def check_stats(report, stats, lock_lost=0, frame_skip=1, lock_acq=1):
    report.note(f"statistics at the end of the frames: {stats}")
    report.check(stats["OVF"] == 0, f"{stats['OVF']} input overflows")
    report.check(stats["OB_DROP"] == 0, f"{stats['OB_DROP']} output-buffer drops")
    report.check(stats["LOCK_ACQ"] == lock_acq, f"lock acquired {stats['LOCK_ACQ']} times")
    report.check(stats["FRAME_SKIP"] == frame_skip, f"{stats['FRAME_SKIP']} frames skipped")
    if lock_lost is not None:
        report.check(stats["LOCK_LOST"] == lock_lost, f"lock lost {stats['LOCK_LOST']} times")
    lock = Harness.field(stats["STATUS"], "STATUS", "LOCK")
    report.check(lock == 1, "the receiver is not locked at the end of the frames")


def check_windows_in_isi_free(report, stimulus, windows, base, max_delay, cfo=0.0, label=""):
    """Window start between the end of the ISI region and the body start."""
    located = scenario.window_offsets(stimulus, windows, base, cfo)
    if not report.check(bool(located), f"{label}no window located"):
        return
    offsets = [o for _, o in located]
    bad = [(d["seq"], o) for d, o in located if not -(8 * d["l_code"] - max_delay) <= o <= 0]
    report.note(f"{label}window start offsets from the body: min {min(offsets)} "
                f"max {max(offsets)}")
    report.check(not bad, f"{label}{len(bad)} windows outside the ISI-free region, "
                          f"first {bad[:1]}")


def real_windows(stimulus, windows, base):
    """Windows of transmitted frames, leaving out those placed in the tail."""
    return [(d, x) for d, x in windows if ((d["frame"] - base) & 0xFFFF) < len(stimulus.configs)]


def float_errors(windows, stimulus, base, ant_en, weights=None, gates=None):
    """Hard-decision errors and decisions of the float chain on the same windows."""
    windows = real_windows(stimulus, windows, base)
    zs = rx_float.WindowReceiver(ant_en, HDL["RV_CE_TF_SHIFT"], gates=gates).run(windows,
                                                                                  weights)
    tx_by_key = {(s.frame, s.index): s for s in stimulus.symbols}
    errors = total = 0
    for desc, _ in windows:
        if desc["sym"] == 0 or desc["seq"] not in zs:
            continue
        sym = tx_by_key.get(((desc["frame"] - base) & 0xFFFF, desc["sym"]))
        if sym is None or zs[desc["seq"]].size * sym.cfg.bits != sym.bits.size:
            continue
        llr = rx_float.maxlog_llr(zs[desc["seq"]], 1.0, sym.cfg.bits)
        errors += np.count_nonzero(rx_float.hard_bits(llr) != sym.bits)
        total += sym.bits.size
    return errors, total


FLOAT_MARGIN = 0.005
FLOAT_LABEL_LIMIT = 0.3


def hold_to_float(report, stimulus, windows, delivered, ant_en, label="", noiseless=False,
                  first_frame=1, at_most=None, check_zeros=False):
    """Hard decisions against the transmitted bits, held to the float chain.

    The float chain runs on the same windows with the estimator's own
    combining weights, and the receiver may miss 0.5 % of the decisions more
    than it. A noiseless run on which the float chain is exact allows no
    wrong and no zero soft bit. at_most keeps a test's own tighter bound.
    """
    if not report.check(bool(windows), f"{label}no window reached the FFT"):
        return None
    if first_frame is None:
        first_frame = scenario.find_first_frame(stimulus, windows, delivered,
                                                scenario.llr_values)
    base = scenario.demodulated(windows)[0][0]["frame"] - first_frame
    weights = {m.seq: m.weights for m in report.model_symbols}
    wrong, total = float_errors(windows, stimulus, base, ant_en, weights)
    report.note(f"{label}float chain on the same windows: {wrong} of {total} decisions wrong")
    # The float chain takes every seed. Where the estimator's gate dropped
    # one, the count with the gate's own decisions is noted as well, so that
    # a loss of the gate can be told from one of the datapath.
    gates = {m.seq: m.seeds for m in report.model_symbols if m.seeds is not None}
    if gates and not all(slope and phase for slope, phase in gates.values()):
        gated, _ = float_errors(windows, stimulus, base, ant_en, weights, gates)
        report.note(f"{label}float chain with the estimator's seed decisions "
                    f"{sorted(gates.values())}: {gated} of {total} decisions wrong")
    # Windows labelled with the wrong transmitted symbols leave the float
    # chain near one error in two, which must not become the allowance.
    report.check(wrong <= FLOAT_LABEL_LIMIT * total,
                 f"{label}the float chain misses {wrong} of {total} decisions, so the windows "
                 "carry the wrong frame labels")
    exact = noiseless and wrong == 0
    if noiseless and not exact:
        # Linear interpolation on the pilot grid cannot follow every channel,
        # so the reference itself misses decisions and the noisy bound applies.
        report.note(f"{label}noiseless, but the float chain is not exact on this channel")
    allow = 0.0 if exact else (wrong / total if total else 0.0) + FLOAT_MARGIN
    if at_most is not None:
        allow = min(allow, at_most)
    return scenario.check_against_tx(report, stimulus, windows, delivered, scenario.llr_values,
                                     label=label, first_frame=first_frame, allow_errors=allow,
                                     check_zeros=check_zeros or exact)


async def chain_run(dut, cfg, connected, ant_en, paths, snr=None, frames=2, mode=0,
                    scale=255, seed=1, label="", dc_shift=None):
    harness = await start(dut)
    report = Report(dut._log)
    configs = [cfg] * frames
    stimulus = scenario.build(configs, harness.num_ant, connected, paths=paths, snr=snr,
                              seed=seed)
    settings = await setup(harness, cfg, ant_en, mode=mode, scale=scale, dc_shift=dc_shift)
    stats = await play(harness, stimulus)
    windows, delivered, tail = collect(harness, report)
    report.check(not tail.beats, f"{len(tail.beats)} beats after the last TLAST")
    check_stats(report, stats)
    expected = scenario.compare_chain(report, windows, delivered, settings, label)
    scenario.check_reports(report, harness.reports(), windows, label)
    await check_counts(report, harness, windows, delivered)
    return harness, report, stimulus, windows, delivered, expected


# -----------------------------------------------------------------------------
# Chain at the default configuration
# -----------------------------------------------------------------------------


async def default_chain(dut, all_antennas, snr):
    rng = np.random.default_rng(11)
    num_ant = int(dut.NUM_ANT.value)
    connected = list(range(num_ant)) if all_antennas else [0]
    ant_en = (1 << num_ant) - 1 if all_antennas else 1
    paths = scenario.test_paths(rng, len(connected))
    harness, report, stimulus, windows, delivered, _ = await chain_run(
        dut, tx.DEFAULT, connected, ant_en, paths, snr=snr)
    base = hold_to_float(report, stimulus, windows, delivered, ant_en, noiseless=snr is None)
    if base is not None:
        check_windows_in_isi_free(report, stimulus, windows, base,
                                  max(p.max_delay for p in paths))
    report.done()


@cocotb.test()
async def chain_one_antenna_noiseless(dut):
    """Default configuration, antenna 0 only, static multipath, no noise: exact decisions."""
    rng = np.random.default_rng(11)
    paths = scenario.test_paths(rng, 1)
    harness, report, stimulus, windows, delivered, _ = await chain_run(
        dut, tx.DEFAULT, [0], 1, paths)
    base = hold_to_float(report, stimulus, windows, delivered, 1, noiseless=True, at_most=0.0,
                         check_zeros=True)
    if base is not None:
        check_windows_in_isi_free(report, stimulus, windows, base, paths[0].max_delay)
        weights = {m.seq: m.weights for m in report.model_symbols}
        wrong, total = float_errors(windows, stimulus, base, 1, weights)
        report.check(wrong == 0, f"the float chain misses {wrong} of {total} decisions")
    report.done()


@cocotb.test()
async def chain_all_antennas_noiseless(dut):
    """Default configuration, every antenna, static multipath, no noise."""
    await default_chain(dut, True, None)


@cocotb.test()
async def chain_one_antenna_awgn(dut):
    """Default configuration, antenna 0 only, static multipath at 20 dB."""
    await default_chain(dut, False, 20.0)


@cocotb.test()
async def chain_all_antennas_awgn(dut):
    """Default configuration, every antenna, static multipath at 20 dB."""
    await default_chain(dut, True, 20.0)


# -----------------------------------------------------------------------------
# Modulations
# -----------------------------------------------------------------------------


@cocotb.test()
async def hard_decisions_all_modulations(dut):
    """QPSK to 1024-QAM at 45 dB, N 1,024: every soft bit decides its bit."""
    failures = []
    for bits in tx.BITS_VALUES:
        rng = np.random.default_rng(bits)
        cfg = Config(n=1024, l=64, b=16, d=12, bits=bits, k=4)
        num_ant = int(dut.NUM_ANT.value)
        paths = scenario.flat_gains(rng, num_ant)
        _, report, stimulus, windows, delivered, _ = await chain_run(
            dut, cfg, list(range(num_ant)), (1 << num_ant) - 1, paths, snr=45.0,
            seed=bits, label=f"{bits} bits: ", dc_shift=DC_SHIFT_STRICT)
        hold_to_float(report, stimulus, windows, delivered, (1 << num_ant) - 1,
                      label=f"{bits} bits: ", at_most=0.0, check_zeros=True)
        failures += report.failures
    scenario.finish(failures)


# -----------------------------------------------------------------------------
# FFT saturation
# -----------------------------------------------------------------------------

# 30 dB above the nominal level, so nearly every sample of an overdriven
# symbol is clipped at the front end and the FFT saturates on all of them.
OVERDRIVE_GAIN = 32


@cocotb.test()
async def chain_fft_saturation(dut):
    """Data symbols of one frame overdriven: FFT_SAT counted and reported, framing kept."""
    harness = await start(dut)
    report = Report(dut._log)
    cfg = Config(n=256, l=32, b=16, d=12, bits=2, k=6)
    num_ant = harness.num_ant
    ant_en = (1 << num_ant) - 1
    rng = np.random.default_rng(131)
    stimulus = scenario.build([cfg] * 4, num_ant, list(range(num_ant)),
                              paths=scenario.flat_gains(rng, num_ant), seed=131)
    loud = [s for s in stimulus.frame_symbols(2) if s.index > 0]
    scenario.overdrive(stimulus, loud, OVERDRIVE_GAIN)
    clipped = scenario.clipped_samples(stimulus)
    settings = await setup(harness, cfg, ant_en, dc_shift=DC_SHIFT_STRICT)
    stats = await play(harness, stimulus)
    windows, delivered, tail = collect(harness, report)
    report.check(not tail.beats, f"{len(tail.beats)} beats after the last TLAST")
    check_stats(report, stats)
    report.check(stats["PRE_MISS"] == 0, f"{stats['PRE_MISS']} preambles missed while locked")
    scenario.compare_chain(report, windows, delivered, settings)
    decoded = scenario.check_reports(report, harness.reports(), windows)
    await check_counts(report, harness, windows, delivered)

    # Saturated symbols against the model
    if not report.check(bool(scenario.demodulated(windows)), "no demodulated window"):
        report.done()
    # Tracking-only windows of the lock frame may come first, so the frame
    # numbering starts from the first demodulated window.
    base = scenario.demodulated(windows)[0][0]["frame"] - 1
    label_of = {d["seq"]: ((d["frame"] - base) & 0xFFFF, d["sym"]) for d, _ in windows}
    saturated = {m.seq for m in report.model_symbols if m.sat}
    loud_keys = {(s.frame, s.index) for s in loud}
    report.note(f"{len(saturated)} of {len(windows)} windows saturate in the model, "
                f"{len(loud)} symbols overdriven")
    report.check(bool(saturated), "no window saturates the FFT model, so the test is void")
    report.check({label_of[seq] for seq in saturated} <= loud_keys,
                 "a symbol that was not overdriven saturated")
    peak = max((np.abs(x).max() for d, x in windows if label_of[d["seq"]] not in loud_keys),
               default=0)
    report.check(peak <= 32760, f"a clean window holds a sample of magnitude {peak:.0f}")
    count = await harness.statistic("FFT_SAT")
    report.check(count == len(saturated),
                 f"FFT_SAT counts {count} symbols, the model saturates {len(saturated)}")
    flagged = [r for r in decoded if (r["flags"] >> HDL["FLAG_FFT_SAT"]) & 1]
    report.check(len(flagged) == len(saturated),
                 f"{len(flagged)} reports carry FLAG_FFT_SAT for {len(saturated)} saturated symbols")

    # Clip counters
    for antenna in range(num_ant):
        got = await harness.read("STAT_CLIP", antenna)
        report.check(got == clipped[antenna],
                     f"STAT_CLIP({antenna}) {got}, {clipped[antenna]} samples clipped")
    events = await harness.statistic("CLIP")
    report.check(max(clipped) <= events <= sum(clipped),
                 f"CLIP counts {events} cycles for {clipped} clipped samples")

    # Framing and the clean frames' decisions
    check_windows_in_isi_free(report, stimulus, windows, base, 0)
    clean = [out for out in delivered if label_of.get(out.seq, (None,))[0] != 2]
    hold_to_float(report, stimulus, windows, clean, ant_en, noiseless=True, at_most=0.0,
                  check_zeros=True)
    report.done()


# -----------------------------------------------------------------------------
# Acquisition
# -----------------------------------------------------------------------------


async def acquisition_case(dut, cfg, snr, seed, cfo_spacings=0.3):
    harness = await start(dut)
    label = f"N{cfg.n} L{cfg.l} {snr} dB: "
    report = Report(dut._log)
    rng = np.random.default_rng(seed)
    num_ant = harness.num_ant
    max_delay = min(scenario.SBC_MAX_DELAY, cfg.l)
    paths = (scenario.test_paths(rng, num_ant, max_delay=max_delay) if max_delay > 15
             else [channel.flat() for _ in range(num_ant)])
    stimulus = scenario.build([cfg] * 4, num_ant, list(range(num_ant)), paths=paths,
                              snr=snr, cfo=cfo_spacings / cfg.n,
                              lead=3 * cfg.n + int(rng.integers(0, cfg.n)), seed=seed)
    ant_en = (1 << num_ant) - 1
    settings = await setup(harness, cfg, ant_en)
    status = await harness.read("STATUS")
    report.check(Harness.field(status, "STATUS", "SEARCH") == 1, f"{label}not in search")
    stats = await play(harness, stimulus)
    windows, delivered, _ = collect(harness, report)
    check_stats(report, stats)
    scenario.compare_chain(report, windows, delivered, settings, label)
    decoded = scenario.check_reports(report, harness.reports(), windows, label)
    await check_counts(report, harness, windows, delivered)
    demod = scenario.demodulated(windows)
    if not report.check(bool(demod), f"{label}no window"):
        return report.failures
    base = demod[0][0]["frame"] - 1
    report.check(demod[0][0]["sym"] == 0, f"{label}first window is not a preamble")
    frames = sorted({(d["frame"] - base) & 0xFFFF for d, _ in demod} & {0, 1, 2, 3})
    report.check(frames == [1, 2, 3], f"{label}windowed frames {frames}, expected 1 to 3")
    isi_end = max(p.max_delay for p in paths)
    check_windows_in_isi_free(report, stimulus, windows, base, isi_end)
    check_first_window(report, decoded, demod, cfg, isi_end, label)
    await check_noisi(report, harness, decoded, windows, base, label)
    hold_to_float(report, stimulus, windows, delivered, ant_en, label=label,
                  at_most=0.02 if snr >= 20 else None)
    return report.failures


def check_first_window(report, decoded, windows, cfg, isi_end, label=""):
    """The first window after lock lies in the ISI-free region when it fits.

    The report's timing is the window start from the scheduled prefix start,
    which the first estimate aligns with the true prefix start.
    """
    backoff = HDL["RV_WIN_BACKOFF"]
    if cfg.l - isi_end < backoff:
        return
    first = next((r for r in decoded if r["seq"] == windows[0][0]["seq"]), None)
    if not report.check(first is not None, f"{label}no report for the first window"):
        return
    report.note(f"{label}first window at {first['timing']} from the prefix start, "
                f"ISI end {isi_end}, L {cfg.l}")
    report.check(isi_end <= first["timing"] <= cfg.l,
                 f"{label}first window starts {first['timing']} samples into the prefix, "
                 f"outside the ISI-free region [{isi_end}, {cfg.l}]")


async def check_noisi(report, harness, decoded, windows, base, label=""):
    """Symbols without an ISI-free position are demodulated, flagged and counted.

    A report carries FLAG_NOISI when its own estimate has no ISI-free region
    or when its window was placed in the no-ISI state, which the window
    descriptor shows. Only the first kind is an estimate counted by NOISI.
    """
    noisi = 1 << HDL["FLAG_NOISI"]
    abort = 1 << HDL["FLAG_ABORT"]
    desc_by_seq = {d["seq"]: d for d, _ in windows}
    real = {seq for seq, d in desc_by_seq.items() if ((d["frame"] - base) & 0xFFFF) in (1, 2, 3)}
    flagged = [r for r in decoded if r["flags"] & noisi and not r["flags"] & abort]
    in_frames = [r for r in flagged if r["seq"] in real]
    own = [r for r in flagged
           if r["seq"] in desc_by_seq and not desc_by_seq[r["seq"]]["flags"] & noisi]
    count = await harness.statistic("NOISI")
    report.note(f"{label}{len(flagged)} reports flagged without ISI-free region "
                f"({len(in_frames)} in the transmitted frames, {len(own)} windowed from their "
                f"own estimate), NOISI statistic {count}")
    report.check(all(r["demod"] for r in in_frames),
                 f"{label}a symbol without ISI-free region was not demodulated")
    report.check(count >= len(own) and (count > 0 or not flagged),
                 f"{label}NOISI statistic {count} for {len(flagged)} flagged reports, "
                 f"{len(own)} of them from their own estimate")


@cocotb.test()
async def acquisition_from_search(dut):
    """Lock on the first preamble, skip that frame, demodulate from the next."""
    nmax = 1 << int(dut.LOG2_NMAX.value)
    cases = [(tx.DEFAULT.with_changes(k=4), 20.0),
             (Config(n=256, l=8, b=8, k=6), 5.0),
             (Config(n=512, l=8, b=8, k=6), 15.0)]
    if LONG:
        cases = []
        for n in tx.N_VALUES:
            if n > nmax:
                continue
            for l in (8, n // 4):
                for snr in (5.0, 15.0, 30.0):
                    cases.append((Config(n=n, l=l, b=8, k=3 if n >= 2048 else 6), snr))
    # VZ_TOP_CASES (N/L/SNR words, 512/8/5) runs part of the list, each case
    # on the seed of its place in the full list.
    chosen = os.environ.get("VZ_TOP_CASES", "").split()
    failures = []
    ran = 0
    for number, (cfg, snr) in enumerate(cases):
        if chosen and f"{cfg.n}/{cfg.l}/{snr:g}" not in chosen:
            continue
        case = await acquisition_case(dut, cfg, snr, 21 + number)
        dut._log.info(f"case N{cfg.n} L{cfg.l} {snr} dB: "
                      f"{'passed' if not case else f'{len(case)} checks failed'}")
        failures += case
        ran += 1
    assert ran, f"no case matches VZ_TOP_CASES {' '.join(chosen)}"
    scenario.finish(failures)


# -----------------------------------------------------------------------------
# Combined-constellation EVM
# -----------------------------------------------------------------------------


def check_evm(report, stimulus, windows, delivered, ant_en, label=""):
    """Combined-constellation EVM of symbol-mode output against the float chain."""
    demod = scenario.demodulated(windows)
    base = demod[0][0]["frame"] - 1 if demod else 0
    # The float chain combines with the estimator's own weights, so the figure
    # measures the arithmetic, not the noise estimates.
    weights = {m.seq: m.weights for m in report.model_symbols}
    reference = rx_float.WindowReceiver(ant_en, HDL["RV_CE_TF_SHIFT"]).run(
        real_windows(stimulus, windows, base), weights)
    measured, ideal = [], []
    for out in delivered:
        if out.seq in reference and all(u["symbol_mode"] for u in out.users):
            z = np.array([scenario.symbol_mode_value(b.data) for b in out.beats])
            if z.size == reference[out.seq].size:
                measured.append(z)
                ideal.append(reference[out.seq])
    if report.check(bool(measured), f"{label}no symbol-mode output to measure"):
        evm = rx_float.evm_db(np.concatenate(measured), np.concatenate(ideal))
        report.note(f"{label}combined-constellation EVM against the float model "
                    f"{evm:.1f} dB over {len(measured)} symbols")
        report.check(evm <= -42.0, f"{label}EVM {evm:.1f} dB above -42 dB")


async def evm_run(dut, cfg, max_delay, trms):
    harness = await start(dut)
    report = Report(dut._log)
    rng = np.random.default_rng(cfg.n)
    num_ant = harness.num_ant
    paths = [channel.exponential_pdp(rng, max_delay, trms) for _ in range(num_ant)]
    ant_en = (1 << num_ant) - 1
    stimulus = scenario.build([cfg] * 3, num_ant, list(range(num_ant)), paths=paths, seed=5)
    settings = await setup(harness, cfg, ant_en, mode=1)
    stats = await play(harness, stimulus)
    windows, delivered, _ = collect(harness, report)
    check_stats(report, stats)
    scenario.compare_chain(report, windows, delivered, settings)
    scenario.check_reports(report, harness.reports(), windows)
    check_evm(report, stimulus, windows, delivered, ant_en, f"N={cfg.n}: ")
    report.done()


@cocotb.test()
async def evm_n256(dut):
    """Symbol output mode, N = 256, noiseless static channel, EVM <= -42 dB."""
    await evm_run(dut, Config(n=256, l=64, b=16, d=12, bits=4, k=4), 32, 4.0)


@cocotb.test()
async def evm_n4096(dut):
    """N = 4,096: EVM <= -42 dB on the large build, commit refused on the small."""
    cfg = Config(n=4096, l=512, b=16, d=12, bits=4, k=2)
    if int(dut.LOG2_NMAX.value) >= 12:
        await evm_run(dut, cfg, 128, 12.0)
        return
    harness = await start(dut)
    before = await harness.read("ACT_CFG0")
    await harness.configure(cfg, immediate=True)
    await ClockCycles(dut.clk, 16)
    status = await harness.read("CFG_STATUS")
    assert Harness.field(status, "CFG_STATUS", "ILLEGAL") == 1, "N = 4,096 accepted"
    assert Harness.field(status, "CFG_STATUS", "ERR_N") == 1, "ERR_N not set"
    assert await harness.read("ACT_CFG0") == before, "active configuration changed"


async def qam1024_case(dut, cfg, label):
    """Soft bits, then symbol mode, on the same noiseless two-path channel."""
    failures = []
    for mode in (0, 1):
        harness = await start(dut)
        report = Report(dut._log)
        num_ant = harness.num_ant
        ant_en = (1 << num_ant) - 1
        paths = channel.two_path(np.random.default_rng(cfg.n), num_ant)
        stimulus = scenario.build([cfg] * 3, num_ant, list(range(num_ant)), paths=paths,
                                  seed=cfg.n + 3)
        await harness.write("WIN_BACKOFF", 2 * cfg.b)
        settings = await setup(harness, cfg, ant_en, mode=mode, dc_shift=DC_SHIFT_STRICT)
        stats = await play(harness, stimulus)
        windows, delivered, _ = collect(harness, report)
        check_stats(report, stats)
        scenario.compare_chain(report, windows, delivered, settings, label)
        scenario.check_reports(report, harness.reports(), windows, label)
        if mode == 0:
            base = hold_to_float(report, stimulus, windows, delivered, ant_en, label=label,
                                 noiseless=True, at_most=0.0, check_zeros=True)
            if base is not None:
                weights = {m.seq: m.weights for m in report.model_symbols}
                wrong, total = float_errors(windows, stimulus, base, ant_en, weights)
                report.check(wrong == 0,
                             f"{label}the float chain misses {wrong} of {total} decisions")
        else:
            check_evm(report, stimulus, windows, delivered, ant_en, label)
        failures += report.failures
    return failures


@cocotb.test()
async def qam1024_two_path_backoff(dut):
    """1024-QAM, D 24, backoff 2B, noiseless two-path channel: exact decisions, EVM."""
    cases = [Config(n=256, l=64, b=16, d=24, bits=10, k=6)]
    if int(dut.LOG2_NMAX.value) >= 12:
        cases.append(Config(n=4096, l=512, b=16, d=24, bits=10, k=2))
    failures = []
    for cfg in cases:
        failures += await qam1024_case(dut, cfg, f"N{cfg.n}: ")
    scenario.finish(failures)


# -----------------------------------------------------------------------------
# Frame skip at lock
# -----------------------------------------------------------------------------


@cocotb.test()
async def frame_skip_every_n(dut):
    """At every N the frames before the one that completes the lock step are skipped."""
    nmax = 1 << int(dut.LOG2_NMAX.value)
    failures = []
    for n in tx.N_VALUES:
        if n > nmax:
            continue
        for k in (1, 2):
            harness = await start(dut)
            report = Report(dut._log)
            label = f"N{n} K{k}: "
            cfg = Config(n=n, l=n // 8, b=16, d=12, bits=4, k=k)
            num_ant = harness.num_ant
            ant_en = (1 << num_ant) - 1
            rng = np.random.default_rng(n + k)
            stimulus = scenario.build([cfg] * 4, num_ant, list(range(num_ant)),
                                      paths=scenario.flat_gains(rng, num_ant), seed=n + k)
            settings = await setup(harness, cfg, ant_en)
            stats = await play(harness, stimulus)
            windows, delivered, _ = collect(harness, report)
            scenario.compare_chain(report, windows, delivered, settings, label)
            decoded = scenario.check_reports(report, harness.reports(), windows, label)
            # The step is taken two symbols after the first region. When that
            # region is the last data symbol of the lock frame, as always with
            # K 1, the next preamble is issued before the step and its frame
            # is skipped with the lock frame.
            lock = [r for r in decoded if r["flags"] >> HDL["FLAG_LOCK_FIRST"] & 1]
            if not report.check(bool(lock), f"{label}no report of a first region"):
                failures += report.failures
                continue
            first = 2 if lock[0]["sym"] == k else 1
            report.note(f"{label}first region is data symbol {lock[0]['sym']}")
            check_stats(report, stats, frame_skip=first)
            demod = scenario.demodulated(windows)
            if demod:
                base = lock[0]["frame"]
                frames = sorted({(d["frame"] - base) & 0xFFFF for d, _ in demod} & {0, 1, 2, 3})
                report.check(frames == list(range(first, 4)),
                             f"{label}windowed frames {frames}, expected {first} to 3")
            hold_to_float(report, stimulus, windows, delivered, ant_en, label=label,
                          noiseless=True, first_frame=first)
            failures += report.failures
    scenario.finish(failures)


# -----------------------------------------------------------------------------
# Enabled antennas
# -----------------------------------------------------------------------------


@cocotb.test()
async def enabled_antennas(dut):
    """Subsets of antennas enabled, the others without strobes."""
    num_ant = int(dut.NUM_ANT.value)
    subsets = [[0], [0, 1]] if num_ant == 4 else [[1]]
    failures = []
    for connected in subsets:
        rng = np.random.default_rng(len(connected))
        cfg = Config(n=256, l=64, b=16, d=6, bits=6, k=4)
        ant_en = sum(1 << a for a in connected)
        paths = scenario.flat_gains(rng, len(connected))
        _, report, stimulus, windows, delivered, _ = await chain_run(
            dut, cfg, connected, ant_en, paths, snr=40.0, label=f"antennas {connected}: ",
            dc_shift=DC_SHIFT_STRICT)
        hold_to_float(report, stimulus, windows, delivered, ant_en,
                      label=f"antennas {connected}: ", at_most=0.001, check_zeros=True)
        failures += report.failures
    scenario.finish(failures)


# -----------------------------------------------------------------------------
# Resets
# -----------------------------------------------------------------------------


async def wait_mid_packet(harness, limit):
    """Returns at a falling edge after two beats of one packet have passed."""
    dut = harness.dut
    for _ in range(0, limit, 256):
        if int(dut.sb_tvalid.value) or int(dut.sb_count.value):
            break
        await ClockCycles(dut.clk, 256)
    else:
        status = await harness.read("STATUS")
        dut._log.info(f"no soft bits after {limit} cycles: STATUS {status:#x}, "
                      f"lock {await harness.statistic('LOCK_ACQ')}, "
                      f"skipped {await harness.statistic('FRAME_SKIP')}, "
                      f"windows {await harness.statistic('SYM_IN')}")
        return False
    beats = 0
    for _ in range(limit):
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(dut.sb_tvalid.value) and int(dut.sb_tready.value):
            beats = 0 if int(dut.sb_tlast.value) else beats + 1
            if beats >= 2:
                await RisingEdge(dut.clk)
                await FallingEdge(dut.clk)
                return True
    return False


async def finish_and_collect(harness, stimulus, report=None):
    await harness.wait_player(4 * len(stimulus.strobes.valid) + 8192)
    await drain(harness)
    await harness.flush()
    return collect(harness, report)


def stimulus_skews(harness):
    return [0, 1, 2, 3][: harness.num_ant]


def reset_stimulus(harness, seed):
    cfg = Config(n=256, l=32, b=16, d=12, bits=4, k=8)
    skew = stimulus_skews(harness)
    stimulus = scenario.build([cfg] * 7, harness.num_ant, list(range(harness.num_ant)),
                              skew=skew, seed=seed)
    return cfg, stimulus


async def check_after_reset(report, harness, stimulus, settings, label):
    windows, delivered, tail = await finish_and_collect(harness, stimulus, report)
    report.check(not tail.beats, f"{label}{len(tail.beats)} beats after the last TLAST")
    scenario.compare_chain(report, windows, delivered, settings, label)
    scenario.check_reports(report, harness.reports(), windows, label)
    hold_to_float(report, stimulus, windows, delivered, settings.ant_en, label=label,
                  noiseless=True, first_frame=None)
    report.check(len(delivered) >= 8, f"{label}only {len(delivered)} symbols after the reset")


@cocotb.test()
async def soft_reset_mid_packet(dut):
    """Soft reset while TREADY is low inside a packet, then reacquisition."""
    harness = await start(dut)
    report = Report(dut._log)
    ant_en = (1 << harness.num_ant) - 1
    cfg, stimulus = reset_stimulus(harness, 31)
    settings = await setup(harness, cfg, ant_en)
    cycles = scenario.player_files(stimulus)
    first_epoch = harness.new_epoch()
    dut.capture_windows.value = 1
    await harness.play(cycles)
    first_cycle = int(dut.cycle.value)
    assert await wait_mid_packet(harness, 200000), "no packet reached the soft-bit port"

    # soft reset requested with the decoder stalled inside a packet
    dut.sb_ready_low.value = 1
    ctrl_enable = 1 << HDL["RF_CTRL_RX_ENABLE_LSB"]
    ctrl_reset = 1 << HDL["RF_CTRL_SOFT_RESET_LSB"]
    await harness.write("CTRL", ctrl_enable | ctrl_reset)
    await ClockCycles(dut.clk, 400)
    status = await harness.read("STATUS")
    report.check(Harness.field(status, "STATUS", "SRST_DONE") == 0,
                 "soft reset took effect with a beat still presented")
    report.check(int(dut.sb_tvalid.value) == 1, "TVALID fell while the beat waited")

    await FallingEdge(dut.clk)
    dut.sb_ready_low.value = 0
    done = False
    for _ in range(64):
        await ClockCycles(dut.clk, 64)
        status = await harness.read("STATUS")
        if Harness.field(status, "STATUS", "SRST_DONE"):
            done = True
            break
    report.check(done, "soft reset did not take effect after TREADY returned")
    offered = 0
    for _ in range(32):
        await FallingEdge(dut.clk)
        offered += int(dut.sb_tvalid.value) | int(dut.rp_tvalid.value)
    report.check(offered == 0, f"a stream offered a transfer in {offered} cycles of soft reset")
    kept = {"ANT_EN": ant_en, "LLR_SCALE": 255, "OUT_MODE": 0}
    for name, value in kept.items():
        got = await harness.read(name)
        report.check(got == value, f"{name} reads {got:#x} after soft reset, written {value:#x}")
    act = await harness.read("ACT_CFG0")
    report.check(Harness.field(act, "CFG0", "N") == cfg.n_code, "active N lost in soft reset")

    await harness.flush()
    # a window open at the soft reset is flushed with the pipeline
    windows, delivered, tail = collect(harness)
    report.check(not tail.beats, "the cut packet was not closed with TLAST")
    if delivered:
        last = delivered[-1]
        report.check(last.users[-1]["abort"] == 1, "the closing beat carries no abort flag")
    scenario.compare_chain(report, windows, delivered, settings, "before reset: ",
                           complete=False)
    reports = harness.reports()
    report.check(bool(reports) and reports[-1].last == 1,
                 "the report stream was left inside a packet")
    scenario.check_reports(report, reports, windows, "before reset: ", complete=False)

    # Release. The receive path leaves reset at the second edge after the
    # write's ACCESS cycle, so the second read's SETUP cycle is the first
    # cycle after the soft reset, chosen to carry a sample.
    harness.new_epoch()
    skews = stimulus_skews(harness)
    results = await harness.apb_sequence(
        [(HDL["RA_CTRL"], ctrl_enable), (HDL["RA_STATUS"], None), (HDL["RA_ID"], None)],
        start_when=lambda c: (c + 4 - first_cycle) % 4 in skews)
    (_, _, write_setup, _), _, (value, error, first, done) = results
    report.check(first == write_setup + 4,
                 f"read SETUP in cycle {first - write_setup} after the write")
    report.check(done == first + 1, "the read in the first cycle after soft reset waited")
    report.check(not error and (value >> HDL["RF_ID_MAGIC_LSB"]) == HDL["RC_ID_MAGIC"],
                 "ID read in the first cycle after soft reset failed")
    status = await harness.read("STATUS")
    report.check(Harness.field(status, "STATUS", "SRST_DONE") == 0, "SRST_DONE still set")
    await check_after_reset(report, harness, stimulus, settings, "after soft reset: ")
    report.note(f"epochs {first_epoch} and {harness.epoch}")
    report.done()


@cocotb.test()
async def hard_reset_mid_traffic(dut):
    """rst_n asserted in mid-traffic, access in the first cycle after it."""
    harness = await start(dut)
    report = Report(dut._log)
    ant_en = (1 << harness.num_ant) - 1
    cfg, stimulus = reset_stimulus(harness, 41)
    await setup(harness, cfg, ant_en)
    cycles = scenario.player_files(stimulus)
    first_epoch = harness.new_epoch()
    dut.capture_windows.value = 1
    await harness.play(cycles)
    first_cycle = int(dut.cycle.value)
    assert await wait_mid_packet(harness, 200000), "no packet reached the soft-bit port"
    skews = stimulus_skews(harness)

    # First reset: a read whose SETUP cycle is the cycle of the release, so
    # inside the reset. It waits and completes in the second cycle after the
    # register block leaves reset, with the reset values.
    dut.rst_n.value = 0
    offered = 0
    for _ in range(12):
        await FallingEdge(dut.clk)
        offered += int(dut.sb_tvalid.value) | int(dut.rp_tvalid.value)
    report.check(offered == 0, f"a stream offered a transfer in {offered} cycles of reset")
    harness.new_epoch()
    release = int(dut.cycle.value)
    dut.rst_n.value = 1
    dut.apb_psel.value = 1
    dut.apb_pwrite.value = 0
    dut.apb_pstrb.value = 0
    dut.apb_paddr.value = HDL["RA_ID"]
    await FallingEdge(dut.clk)
    dut.apb_penable.value = 1
    done = None
    for _ in range(64):
        await ReadOnly()
        if int(dut.apb_pready.value):
            done = int(dut.cycle.value)
            value = int(dut.apb_prdata.value)
            break
        await FallingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    report.check(done == release + 3,
                 f"the held access completed {None if done is None else done - release} "
                 "cycles after the release, expected 3")
    if done is not None:
        report.check((value >> HDL["RF_ID_MAGIC_LSB"]) == HDL["RC_ID_MAGIC"],
                     f"ID reads {value:#x} after reset")
        report.check(Harness.field(value, "ID", "ANT") == harness.num_ant, "ID.ANT wrong")
        report.check(Harness.field(value, "ID", "LOG2_NMAX") == harness.log2_nmax,
                     "ID.LOG2_NMAX wrong")
    # ANT_EN holds one bit per antenna of the build
    reset_values = {"CTRL": HDL["RV_CTRL"], "LLR_SCALE": HDL["RV_LLR_SCALE"],
                    "OUT_MODE": HDL["RV_OUT_MODE"],
                    "ANT_EN": HDL["RV_ANT_EN"] & ((1 << harness.num_ant) - 1)}
    for name, value in reset_values.items():
        got = await harness.read(name)
        report.check(got == value, f"{name} reads {got:#x} after reset, expected {value:#x}")
    report.check(await harness.read("ACT_CFG0") == HDL["RV_CFG0"], "ACT_CFG0 not at reset value")

    # Second reset: a write whose SETUP cycle is the first cycle after the
    # register block leaves reset completes without a wait state and takes
    # effect. The receive path leaves reset two cycles later, in a cycle that
    # carries a sample.
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 6)
    await FallingEdge(dut.clk)
    while (int(dut.cycle.value) + 4 - first_cycle) % 4 not in skews:
        await FallingEdge(dut.clk)
    release = int(dut.cycle.value)
    dut.rst_n.value = 1
    harness.new_epoch()
    results = await harness.apb_sequence(
        [(HDL["RA_ANT_EN"], 1), (HDL["RA_ANT_EN"], None)],
        start_when=lambda c: c == release + 2)
    (_, error, write_setup, done), (value, _, _, _) = results
    report.check(write_setup == release + 2 and done == write_setup + 1,
                 f"write SETUP {write_setup - release}, ACCESS {done - release} cycles "
                 "after release")
    report.check(not error and value == 1, f"ANT_EN reads {value} after the first-cycle write")
    await harness.write("ANT_EN", ant_en)

    settings = await setup(harness, cfg, ant_en)
    await check_after_reset(report, harness, stimulus, settings, "after reset: ")

    # Reports sent before the first reset
    packets, _ = split_symbols(harness.reports(first_epoch))
    whole = [scenario.decode_report(p.beats) for p in packets
             if len(p.beats) == 3 and not any(b.user & 1 for b in p.beats)]
    report.check(bool(whole), "no report before the first reset")
    scenario.check_spreads(report, whole, harness.windows(first_epoch)[0], "before reset: ")
    report.done()


# -----------------------------------------------------------------------------
# Reconfiguration
# -----------------------------------------------------------------------------


def random_configs(count, seed, nmax):
    """A start at N = 256 and a random change of L, N, B, D or modulation per frame."""
    rng = np.random.default_rng(seed)
    cfg = Config(n=256, l=32, b=16, d=12, bits=4, k=4)
    configs = [cfg]
    sizes = [n for n in (256, 512) if n <= nmax]
    for index in range(1, count):
        while True:
            changes = {}
            if index % 4 == 1:
                choice = ["l"]
            elif index % 4 == 2:
                choice = ["n", "l"]
            else:
                choice = list(rng.choice(["l", "n", "b", "d", "bits"],
                                         size=rng.integers(1, 4), replace=False))
            if "n" in choice and index % 4 == 2 and len(sizes) > 1:
                changes["n"] = next(n for n in sizes if n != cfg.n)
            elif "n" in choice:
                changes["n"] = int(rng.choice(sizes))
            if "b" in choice:
                changes["b"] = int(rng.choice(tx.B_VALUES))
            if "d" in choice:
                changes["d"] = int(rng.choice(tx.D_VALUES))
            if "bits" in choice:
                changes["bits"] = int(rng.choice(tx.BITS_VALUES))
            new = cfg.with_changes(**changes)
            if "l" in choice or not new.is_legal(nmax):
                low = new.b // 8
                high = new.n // 32
                new = new.with_changes(l=8 * int(rng.integers(low, high + 1)))
            if index % 4 == 2 and new.l == cfg.l:
                continue
            if new.is_legal(nmax) and new != cfg:
                break
        configs.append(new)
        cfg = new
    return configs


@cocotb.test()
async def reconfiguration_run(dut):
    """Random changes at every frame boundary: nothing lost, duplicated or mislabelled."""
    harness = await start(dut)
    report = Report(dut._log)
    frames = 40
    configs = random_configs(frames, 51, 1 << harness.log2_nmax)
    report.note("frames: " + ", ".join(f"N{c.n} L{c.l} B{c.b} D{c.d} m{c.bits}" for c in configs))
    both = [f for f in range(1, frames)
            if configs[f].n != configs[f - 1].n and configs[f].l != configs[f - 1].l]
    prefix_only = [f for f in range(1, frames)
                   if configs[f] == configs[f - 1].with_changes(l=configs[f].l)]
    report.check(bool(both), "no frame changes N and L together")
    report.check(bool(prefix_only), "no prefix-only change")
    report.check({c.bits for c in configs} == set(tx.BITS_VALUES),
                 f"modulations {sorted({c.bits for c in configs})} do not cover all five")
    ant_en = (1 << harness.num_ant) - 1
    stimulus = scenario.build(configs, harness.num_ant, list(range(harness.num_ant)),
                              seed=51)
    await harness.write("SBC_AVG", 16)
    settings = await setup(harness, configs[0], ant_en, dc_shift=DC_SHIFT_STRICT)
    cycles = scenario.player_files(stimulus)
    harness.new_epoch()
    dut.capture_windows.value = 1
    await harness.play(cycles)

    locked = False
    for _ in range(400):
        await ClockCycles(dut.clk, 256)
        status = await harness.read("STATUS")
        if Harness.field(status, "STATUS", "LOCK"):
            locked = True
            break
    assert locked, "no lock on the first preamble"
    frame0 = Harness.field(status, "STATUS", "FRAME")
    report.note(f"locked in frame {frame0}")
    for index in range(1, frames):
        if index == frames // 2:
            # threshold rewritten while tracking
            await harness.write("SBC_THRESH", 0xB000)
        await harness.configure(configs[index], frame=frame0 + index, immediate=False)
        for _ in range(1000):
            await ClockCycles(dut.clk, 256)
            pending = await harness.read("CFG_STATUS")
            if not Harness.field(pending, "CFG_STATUS", "PEND_VALID"):
                break
        report.check(not Harness.field(pending, "CFG_STATUS", "LATE"),
                     f"commit for frame {frame0 + index} applied late")

    end = frames_end(stimulus)
    while int(dut.player_position.value) < end and int(dut.player_busy.value):
        await ClockCycles(dut.clk, 1024)
    stats = {e: await harness.statistic(e) for e in ("OVF", "OB_DROP", "LOCK_ACQ", "LOCK_LOST",
                                                     "FRAME_SKIP", "CFG_LATE", "CFG_ILLEGAL",
                                                     "PRE_MISS")}
    stats["STATUS"] = await harness.read("STATUS")
    check_stats(report, stats)
    report.check(stats["CFG_LATE"] == 0 and stats["CFG_ILLEGAL"] == 0,
                 "a commit was late or refused")
    report.check(stats["PRE_MISS"] == 0, f"{stats['PRE_MISS']} preambles missed while locked")
    windows, delivered, tail = await finish_and_collect(harness, stimulus, report)
    scenario.compare_chain(report, windows, delivered, settings)
    scenario.check_reports(report, harness.reports(), windows)
    await check_counts(report, harness, windows, delivered)
    base = hold_to_float(report, stimulus, windows, delivered, ant_en, noiseless=True)
    if base is not None:
        check_windows_in_isi_free(report, stimulus, windows, base, 0)
        # every frame windowed whole with its own configuration, the last one
        # up to the end of the run
        for frame in range(1, frames - 1):
            got = sorted(d["sym"] for d, _ in windows if ((d["frame"] - base) & 0xFFFF) == frame)
            report.check(got == list(range(configs[frame].k + 1)),
                         f"frame {frame} windowed symbols {got}, "
                         f"expected 0 to {configs[frame].k}")
        report.note(f"N and L changed together at frames {both}, prefix-only at {prefix_only}")

    # one tag per frame, a new one at every change
    tags = {}
    for desc, _ in scenario.demodulated(windows):
        frame = (desc["frame"] - base) & 0xFFFF
        if frame < frames:
            tags.setdefault(frame, set()).add(desc["tag"])
    report.check(all(len(t) == 1 for t in tags.values()), f"several tags in one frame: {tags}")
    ordered = [next(iter(tags[f])) for f in sorted(tags)]
    report.check(all(a != b for a, b in zip(ordered, ordered[1:])),
                 "a configuration change kept the previous tag")
    data_windows = sum(1 for d, _ in scenario.demodulated(windows) if d["sym"])
    report.check(len(delivered) == data_windows,
                 f"{len(delivered)} symbols out for {data_windows} data windows")
    want = sum(c.k for c in configs[1:])
    report.check(data_windows >= want - configs[-1].k,
                 f"{data_windows} data windows for {want} transmitted data symbols")
    report.done()


# -----------------------------------------------------------------------------
# Named-frame changes, each committed two frames ahead
# -----------------------------------------------------------------------------
# Frames count from the lock frame, 0. The schedule error that one
# configuration leaves must not reach the windows of the next, and with one
# path every window start from the prefix start to the body start is ISI-free.

NAMED_START = Config(n=256, l=32, b=8, d=12, bits=4, k=3)
NAMED_CHANGES = ((12, dict(n=512, l=32, b=32, d=6, bits=8, k=3)),
                 (15, dict(l=88)),
                 (18, dict(n=256, l=32, b=32, d=12, bits=4, k=5)),
                 (21, dict(n=256, l=8, b=8, d=12, bits=8, k=6)))
NAMED_FRAMES = 25
NAMED_SEED = 1221


def named_configs():
    cfg = NAMED_START
    changes = dict(NAMED_CHANGES)
    configs = []
    for frame in range(NAMED_FRAMES):
        if frame in changes:
            cfg = cfg.with_changes(**changes[frame])
        configs.append(cfg)
    return configs


async def commit_two_ahead(harness, configs, result):
    """Commits each new configuration for its frame while the frame two before runs."""
    dut = harness.dut
    for _ in range(4000):
        await ClockCycles(dut.clk, 64)
        status = await harness.read("STATUS")
        if Harness.field(status, "STATUS", "LOCK"):
            break
    else:
        result["error"] = "no lock"
        return
    lock = Harness.field(status, "STATUS", "FRAME")
    result["lock"] = lock
    result["made"] = []
    for frame in range(1, len(configs)):
        if configs[frame] == configs[frame - 1]:
            continue
        for _ in range(4000):
            status = await harness.read("STATUS")
            current = (Harness.field(status, "STATUS", "FRAME") - lock) & 0xFFFF
            if current >= frame - 2:
                break
            await ClockCycles(dut.clk, 128)
        await harness.configure(configs[frame], frame=lock + frame, immediate=False)
        result["made"].append((frame, current))


def decisions_by_frame(stimulus, windows, delivered, base):
    """{frame: {symbol: (wrong, zero, soft bits)}} of the delivered data symbols."""
    tx_by_key = {(s.frame, s.index): s for s in stimulus.symbols}
    data = {d["seq"]: d for d, _ in scenario.demodulated(windows) if d["sym"]}
    counts = {}
    for out in delivered:
        desc = data.get(out.seq)
        if desc is None or any(u["abort"] for u in out.users):
            continue
        sym = tx_by_key.get(((desc["frame"] - base) & 0xFFFF, desc["sym"]))
        if sym is None:
            continue
        llr = np.array([scenario.llr_values(b.data, sym.cfg.bits) for b in out.beats]).reshape(-1)
        if llr.size != sym.bits.size:
            counts.setdefault(sym.frame, {})[sym.index] = (sym.bits.size, 0, sym.bits.size)
            continue
        wrong = np.count_nonzero(((llr < 0) & (sym.bits == 0)) | ((llr > 0) & (sym.bits == 1)))
        counts.setdefault(sym.frame, {})[sym.index] = (int(wrong), int(np.count_nonzero(llr == 0)),
                                                       int(llr.size))
    return counts


@cocotb.test()
async def reconfiguration_run_decisions(dut):
    """Named-frame changes over N 512 with L 88 and B 32 to L 8: every window in the
    prefix and every decision right, with the lock kept."""
    harness = await start(dut)
    report = Report(dut._log)
    configs = named_configs()
    frames = len(configs)
    num_ant = harness.num_ant
    ant_en = (1 << num_ant) - 1
    stimulus = scenario.build(configs, num_ant, list(range(num_ant)), seed=NAMED_SEED)
    # every register other than the configuration keeps its reset value
    settings = await setup(harness, configs[0], ant_en, scale=HDL["RV_LLR_SCALE"])
    committed = {}
    cocotb.start_soon(commit_two_ahead(harness, configs, committed))
    stats = await play(harness, stimulus)
    windows, delivered, tail = collect(harness, report)
    report.check(not tail.beats, f"{len(tail.beats)} beats after the last TLAST")

    # Commits and counters
    made = committed.get("made", [])
    report.note(f"commits (frame, frame at the commit): {made}")
    report.check(len(made) == len(NAMED_CHANGES) and all(at == f - 2 for f, at in made),
                 f"commits not made two frames ahead: {committed}")
    report.check(stats["CFG_LATE"] == 0 and stats["CFG_ILLEGAL"] == 0,
                 f"{stats['CFG_LATE']} late and {stats['CFG_ILLEGAL']} refused commits")
    report.check(stats["PRE_MISS"] == 0, f"{stats['PRE_MISS']} preambles missed while locked")
    scenario.compare_chain(report, windows, delivered, settings)
    decoded = scenario.check_reports(report, harness.reports(), windows)
    await check_counts(report, harness, windows, delivered)
    firsts = [r for r in decoded if r["flags"] >> HDL["FLAG_LOCK_FIRST"] & 1]
    if not report.check(bool(firsts) and "lock" in committed,
                        f"no first region or no lock seen: {committed}"):
        check_stats(report, stats)
        report.done()
        return
    base = firsts[0]["frame"]
    report.check(base == committed["lock"],
                 f"first region in frame {base}, lock read in frame {committed['lock']}")

    def frame_of(desc):
        return (desc["frame"] - base) & 0xFFFF

    # Frames demodulated, the lock frame being the first preamble sent
    demod = scenario.demodulated(windows)
    shown = sorted({frame_of(d) for d, _ in demod if frame_of(d) < frames})
    if not report.check(bool(shown) and shown[0] < NAMED_CHANGES[0][0],
                        f"no frame demodulated before the first change: {shown}"):
        check_stats(report, stats)
        report.done()
        return
    first = shown[0]
    check_stats(report, stats, frame_skip=first)
    found = scenario.find_first_frame(stimulus, windows, delivered, scenario.llr_values)
    report.check(found == first, f"first demodulated window is transmitted frame {found}, "
                                 f"labelled {first} from the lock frame")
    judged = list(range(first, frames))
    report.check(shown == judged, f"frames demodulated {shown}, expected {first} to "
                                  f"{frames - 1}")
    timing = [f"{frame_of(r)}.{r['sym']}:{r['move']}/{r['timing']}/"
              f"{round(scenario.signed(r['snr'], 16) / 256, 1)}"
              for r in decoded if r["demod"] and NAMED_CHANGES[0][0] - 1 <= frame_of(r) < frames]
    report.note("reports (frame.symbol:move/timing/SNR dB): " + " ".join(timing))

    # Every symbol windowed once with its frame's configuration
    seen = {}
    for desc, _ in demod:
        if frame_of(desc) < frames:
            seen.setdefault((frame_of(desc), desc["sym"]), []).append(desc)
    twice = sorted(key for key, labelled in seen.items() if len(labelled) > 1)
    report.check(not twice, f"{len(twice)} symbols windowed more than once, first "
                            f"(frame, symbol) {twice[:3]}")
    mislabelled = []
    for (frame, symbol), labelled in sorted(seen.items()):
        cfg = configs[frame]
        want = (cfg.n_code, cfg.l_code, cfg.b_code, cfg.d_code, cfg.m_code, cfg.k)
        if symbol > cfg.k or any((d["n_code"], d["l_code"], d["b_code"], d["d_code"],
                                  d["m_code"], d["k"]) != want for d in labelled):
            mislabelled.append((frame, symbol))
    report.check(not mislabelled, f"{len(mislabelled)} windows labelled with a symbol or "
                                  f"configuration that their frame does not have, first "
                                  f"(frame, symbol) {mislabelled[:3]}")
    missing = [(f, j) for f in judged for j in range(configs[f].k + 1) if (f, j) not in seen]
    report.check(not missing, f"{len(missing)} symbols of frames {first} to {frames - 1} not "
                              f"windowed, first (frame, symbol) {missing[:3]}")

    # Window start from the prefix start to the body start
    located = scenario.window_offsets(stimulus, windows, base)
    rows = {}
    for desc, offset in located:
        rows.setdefault(frame_of(desc), []).append(offset)
    report.note("window start from the body by frame: "
                + " ".join(f"{f}:{min(o)}..{max(o)}" for f, o in sorted(rows.items())))
    outside = [(frame_of(d), d["sym"], o, configs[frame_of(d)].l) for d, o in located
               if frame_of(d) < frames and not -configs[frame_of(d)].l <= o <= 0]
    report.check(len(located) == len(seen) and not outside,
                 f"{len(outside)} of {len(located)} windows outside the prefix, first "
                 f"(frame, symbol, offset, L) {outside[:3]}")

    # Every decision right
    counts = decisions_by_frame(stimulus, windows, delivered, base)
    undelivered = [(f, j) for f in judged for j in range(1, configs[f].k + 1)
                   if j not in counts.get(f, {})]
    report.check(not undelivered, f"{len(undelivered)} data symbols of frames {first} to "
                                  f"{frames - 1} not delivered, first (frame, symbol) "
                                  f"{undelivered[:3]}")
    bad = [(f, j, *counts[f][j][:2]) for f in sorted(counts) for j in sorted(counts[f])
           if counts[f][j][0] or counts[f][j][1]]
    wrong = sum(c[0] for row in counts.values() for c in row.values())
    total = sum(c[2] for row in counts.values() for c in row.values())
    report.note("(wrong, zero, soft bits) by frame: "
                + " ".join(f"{f}:{tuple(map(sum, zip(*counts[f].values())))}"
                           for f in sorted(counts)))
    report.check(total > 0 and not bad,
                 f"{len(bad)} symbols with wrong or zero soft bits, {wrong} of {total} "
                 f"decisions wrong, first (frame, symbol, wrong, zero) {bad[:3]}")
    report.done()


# -----------------------------------------------------------------------------
# Throughput
# -----------------------------------------------------------------------------


STALL_LEN = 2048


async def throughput_case(dut, cfg, stall_period, at_last, noiseless, label):
    harness = await start(dut)
    report = Report(dut._log)
    ant_en = (1 << harness.num_ant) - 1
    stimulus = scenario.build([cfg] * 3, harness.num_ant, list(range(harness.num_ant)),
                              skew=[0, 1, 2, 3][: harness.num_ant],
                              snr=None if noiseless else 40.0, seed=61)
    harness.ready("sb", mode=2, stall_len=STALL_LEN, stall_period=stall_period,
                  stall_at_last=at_last)
    harness.ready("rp", mode=1, chance=0x8000, seed=7)
    await FallingEdge(dut.clk)
    dut.ready_load.value = 1
    await FallingEdge(dut.clk)
    dut.ready_load.value = 0
    settings = await setup(harness, cfg, ant_en, dc_shift=DC_SHIFT_STRICT if noiseless else None)
    stats = await play(harness, stimulus)
    windows, delivered, tail = collect(harness, report)
    check_stats(report, stats)
    expected = scenario.compare_chain(report, windows, delivered, settings, label)
    scenario.check_reports(report, harness.reports(), windows, label)
    await check_counts(report, harness, windows, delivered)
    report.check([e.seq for e in expected] == [d.seq for d in delivered],
                 f"{label}the delivered symbols differ from the symbols in")
    report.check(not any(u["drop"] for d in delivered for u in d.users),
                 f"{label}a drop flag was set")
    hold_to_float(report, stimulus, windows, delivered, ant_en, label=label,
                  noiseless=noiseless, at_most=0.0, check_zeros=True)
    return report.failures


@cocotb.test()
async def throughput_decoder_stalls(dut):
    """Full-rate input on every antenna, decoder stalls of 2,048 cycles."""
    nmax = 1 << int(dut.LOG2_NMAX.value)
    failures = await throughput_case(dut, Config(n=256, l=8, b=8, d=6, bits=2, k=16),
                                     STALL_LEN + 1024, False, False, "N256: ")

    # Largest N, shortest L, 1024-QAM and D 24 give the most beats per symbol.
    # A stall starts at every TLAST and another every 8,192 cycles, so one
    # crosses every symbol boundary and TREADY is still high for more cycles
    # of a symbol period than the symbol has beats.
    cfg = Config(n=nmax, l=8, b=8, d=24, bits=10, k=3)
    period = 4 * cfg.symbol_len
    ready_cycles = period - STALL_LEN * (1 + -(-period // 8192))
    beats = max(tx.data_count(cfg, s) for s in range(1, cfg.k + 1))
    assert ready_cycles > beats, f"decoder rate {ready_cycles} below {beats} beats a symbol"
    failures += await throughput_case(dut, cfg, 8192, True, True, f"N{nmax}: ")
    scenario.finish(failures)


def buffer_words(nmax):
    """Output-buffer capacity in two-beat words: the largest symbol of the build
    (D 24, stagger phase 0) plus 512 beats, plus 8 words of padding."""
    largest = tx.data_count(Config(n=nmax, l=8, d=24), 1)
    return -(-(largest + 512) // 2) + 8


async def statistics_at_end(harness, end):
    """Statistics read within 64 cycles of the end of the frames.

    The stall outlasts the frames, so the schedule would otherwise have checked
    the next preamble slot in the silent tail before the read."""
    dut = harness.dut
    while int(dut.player_position.value) < end and int(dut.player_busy.value):
        await ClockCycles(dut.clk, 64)
    stats = {e: await harness.statistic(e) for e in ("OVF", "OB_DROP", "LOCK_ACQ", "LOCK_LOST",
                                                     "FRAME_SKIP", "PRE_MISS", "RP_DROP")}
    stats["STATUS"] = await harness.read("STATUS")
    return stats


async def stall_after_symbol(harness, limit):
    """Holds TREADY low from the cycle after the first symbol's TLAST is taken."""
    dut = harness.dut
    for _ in range(0, limit, 256):
        if int(dut.sb_count.value):
            break
        await ClockCycles(dut.clk, 256)
    else:
        return False
    for _ in range(limit):
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(dut.sb_tvalid.value) and int(dut.sb_tready.value) and int(dut.sb_tlast.value):
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            dut.sb_ready_low.value = 1
            return True
    return False


@cocotb.test()
async def throughput_output_drop(dut):
    """Decoder stalled past the buffer depth: whole symbols dropped, counted and flagged."""
    harness = await start(dut)
    report = Report(dut._log)
    cfg = Config(n=256, l=32, b=16, d=24, bits=2, k=16)
    num_ant = harness.num_ant
    ant_en = (1 << num_ant) - 1
    rng = np.random.default_rng(141)
    stimulus = scenario.build([cfg] * 4, num_ant, list(range(num_ant)),
                              paths=scenario.flat_gains(rng, num_ant), seed=141)
    settings = await setup(harness, cfg, ant_en, dc_shift=DC_SHIFT_STRICT)

    # Every data symbol of this configuration takes 100 words, so the buffer,
    # empty when the stall starts, admits exactly capacity // 100 of them.
    words = {-(-tx.data_count(cfg, j) // 2) for j in range(1, cfg.k + 1)}
    assert len(words) == 1, f"symbols of {sorted(words)} words"
    words = words.pop()
    capacity = buffer_words(1 << harness.log2_nmax)
    admitted = capacity // words
    stall = 4 * cfg.symbol_len * (admitted + 6)

    cycles = scenario.player_files(stimulus)
    harness.new_epoch()
    dut.capture_windows.value = 1
    await harness.play(cycles)
    at_end = cocotb.start_soon(statistics_at_end(harness, frames_end(stimulus)))
    assert await stall_after_symbol(harness, 400000), "no symbol reached the soft-bit port"
    await ClockCycles(dut.clk, stall)
    await FallingEdge(dut.clk)
    dut.sb_ready_low.value = 0
    report.note(f"TREADY held low for {stall} cycles, buffer of {capacity} words, "
                f"{words} words a symbol")

    stats = await at_end
    report.note(f"statistics at the end of the frames: {stats}")
    report.check(stats["OVF"] == 0, f"{stats['OVF']} input overflows")
    report.check(stats["LOCK_ACQ"] == 1 and stats["LOCK_LOST"] == 0,
                 f"lock acquired {stats['LOCK_ACQ']} and lost {stats['LOCK_LOST']} times")
    report.check(stats["FRAME_SKIP"] == 1, f"{stats['FRAME_SKIP']} frames skipped")
    report.check(stats["PRE_MISS"] == 0, f"{stats['PRE_MISS']} preambles missed while locked")
    report.check(stats["RP_DROP"] == 0, f"{stats['RP_DROP']} reports dropped")
    report.check(Harness.field(stats["STATUS"], "STATUS", "LOCK") == 1,
                 "the receiver is not locked at the end of the frames")

    windows, delivered, tail = await finish_and_collect(harness, stimulus, report)
    report.check(not tail.beats, f"{len(tail.beats)} beats after the last TLAST")
    report.check(not any(u["abort"] for out in delivered for u in out.users),
                 "a delivered symbol carries the abort flag")
    expected = scenario.compare_chain(report, windows, delivered, settings)
    scenario.check_reports(report, harness.reports(), windows)
    await check_counts(report, harness, windows, delivered)

    # One run of drops, right after the symbols the buffer could hold
    order = [e.seq for e in expected]
    kept = [order.index(out.seq) for out in delivered if out.seq in order]
    lost = sorted(set(range(len(order))) - set(kept))
    drops = await harness.statistic("OB_DROP")
    report.note(f"{len(order)} data symbols windowed, {len(delivered)} delivered, positions "
                f"{lost[:1]} to {lost[-1:]} lost, OB_DROP {drops}")
    report.check(drops > 0, "the stall dropped no symbol")
    report.check(len(lost) == drops, f"{len(lost)} symbols missing for OB_DROP {drops}")
    report.check(lost == list(range(1 + admitted, 1 + admitted + len(lost))),
                 f"dropped positions {lost[:3]}..., expected a run from {1 + admitted} "
                 f"after {admitted} symbols buffered")
    flagged = [order.index(out.seq) for out in delivered if out.users[0]["drop"]]
    report.check(flagged == ([lost[-1] + 1] if lost else []),
                 f"drop flag on positions {flagged}, expected only on the first after the run")
    hold_to_float(report, stimulus, windows, delivered, ant_en, noiseless=True, at_most=0.0,
                  check_zeros=True)
    report.done()


# -----------------------------------------------------------------------------
# Commit against the application point
# -----------------------------------------------------------------------------


async def commit_at(harness, word0, word1, frame, cycle):
    """Commit with the COMMIT write completing as close to cycle as possible."""
    dut = harness.dut
    await harness.write("SHD_CFG0", word0)
    await harness.write("SHD_CFG1", word1)
    while int(dut.cycle.value) < cycle - 64:
        await ClockCycles(dut.clk, 32)
    while int(dut.cycle.value) < cycle - 2:
        await RisingEdge(dut.clk)
    await harness.apb(HDL["RA_COMMIT"], (frame & 0xFFFF) << HDL["RF_COMMIT_FRAME_LSB"])
    return int(dut.cycle.value) - 1


@cocotb.test()
async def commit_race(dut):
    """Commits around the application point apply in that frame or, late, in the next."""
    harness = await start(dut)
    report = Report(dut._log)
    cfg = Config(n=256, l=32, b=16, d=12, bits=4, k=2)
    frames = 40
    num_ant = harness.num_ant
    stimulus = scenario.build([cfg] * frames, num_ant, list(range(num_ant)),
                              skew=[0] * num_ant, seed=71)
    settings = await setup(harness, cfg, (1 << num_ant) - 1)
    cycles = scenario.player_files(stimulus)
    harness.new_epoch()
    dut.capture_windows.value = 1
    await harness.play(cycles)
    first_cycle = int(dut.cycle.value)
    preamble = {s.frame: first_cycle + 4 * (stimulus.lead + s.start)
                for s in stimulus.symbols if s.index == 0}

    locked = False
    for _ in range(400):
        await ClockCycles(dut.clk, 128)
        status = await harness.read("STATUS")
        if Harness.field(status, "STATUS", "LOCK"):
            locked = True
            break
    assert locked, "no lock on the first preamble"
    frame0 = Harness.field(status, "STATUS", "FRAME")
    h = HDL
    word1 = (cfg.l_code << h["RF_CFG1_L_LSB"]) | (cfg.k << h["RF_CFG1_K_LSB"])
    state = dict(frame=2, mod=cfg.m_code)
    mods = {}
    attempts = []

    async def attempt(offset):
        frame = state["frame"]
        new = 1 - state["mod"]
        word0 = ((cfg.n_code << h["RF_CFG0_N_LSB"]) | (cfg.b_code << h["RF_CFG0_B_LSB"])
                 | (cfg.d_code << h["RF_CFG0_D_LSB"]) | (new << h["RF_CFG0_MOD_LSB"]))
        done = await commit_at(harness, word0, word1, frame0 + frame,
                               preamble[frame] + 4 * offset)
        actual = (done - preamble[frame]) // 4
        while int(dut.cycle.value) < preamble[frame] + 4 * 300:
            await ClockCycles(dut.clk, 64)
        late = Harness.field(await harness.read("ACT_CFG0"), "CFG0", "MOD") != new
        report.note(f"commit {actual} groups from frame {frame}'s preamble: "
                    f"{'late' if late else 'on time'}")
        attempts.append((actual, late))
        mods[frame + int(late)] = new
        state["mod"] = new
        state["frame"] = frame + (2 if late else 1)
        if late:
            while int(dut.cycle.value) < preamble[frame + 1] + 4 * 300:
                await ClockCycles(dut.clk, 64)
        return actual, late

    low, high = -600, 0
    for offset in (low, high):
        await attempt(offset)
    while high - low > 1 and state["frame"] < frames - 8:
        actual, late = await attempt((low + high) // 2)
        if late:
            high = min(high, actual)
        else:
            low = max(low, actual)
    for offset in (high - 2, high - 1, high, high + 1):
        if state["frame"] < frames - 3:
            await attempt(offset)
    tried = attempts
    on_time = [a[0] for a in tried if not a[1]]
    late = [a[0] for a in tried if a[1]]
    report.check(bool(on_time) and bool(late), "the sweep did not find the application point")
    if on_time and late:
        report.check(max(on_time) < min(late), f"on-time and late commits interleave: {tried}")
        report.note(f"application point between {max(on_time)} and {min(late)} groups")
    report.check(await harness.statistic("CFG_LATE") == len(late),
                 "the late-commit count differs from the late commits seen")

    windows, delivered, _ = await finish_and_collect(harness, stimulus, report)
    scenario.compare_chain(report, windows, delivered, settings)
    # The committed modulation differs from the transmitted one on purpose,
    # so decisions are not judged here.
    scenario.check_reports(report, harness.reports(), windows)
    # transmitted frame f is the receiver's frame frame0 + f
    base = frame0
    expected_mod = cfg.m_code
    per_frame = {}
    for desc, _ in scenario.demodulated(windows):
        per_frame.setdefault((desc["frame"] - base) & 0xFFFF, set()).add(
            (desc["m_code"], desc["tag"]))
    for f in sorted(per_frame):
        expected_mod = mods.get(f, expected_mod)
        report.check(len(per_frame[f]) == 1, f"frame {f} carries several configurations")
        report.check({m for m, _ in per_frame[f]} == {expected_mod},
                     f"frame {f} modulation {per_frame[f]}, expected {expected_mod}")
    report.done()


# -----------------------------------------------------------------------------
# Sampling drift and schedule moves
# -----------------------------------------------------------------------------


async def drift_moves_case(dut, seed, drift, label):
    """Failures of one 400 ppm realization: the EVM target and the decisions."""
    harness = await start(dut)
    report = Report(dut._log)
    rng = np.random.default_rng(seed)
    cfg = Config(n=256, l=64, b=8, d=12, bits=2, k=16)
    num_ant = harness.num_ant
    paths = [channel.exponential_pdp(rng, 16, 3.0) for _ in range(num_ant)]
    stimulus = scenario.build([cfg] * 4, num_ant, list(range(num_ant)), paths=paths,
                              drift=drift, seed=seed)
    settings = await setup(harness, cfg, (1 << num_ant) - 1, mode=1)
    stats = await play(harness, stimulus)
    windows, delivered, _ = collect(harness, report)
    report.note(f"{label}statistics at the end of the frames: {stats}")
    check_stats(report, stats)
    scenario.compare_chain(report, windows, delivered, settings, label)
    scenario.check_reports(report, harness.reports(), windows, label)
    if not report.check(bool(scenario.demodulated(windows)), f"{label}no window"):
        return report.failures
    base = scenario.demodulated(windows)[0][0]["frame"] - 1
    check_windows_in_isi_free(report, stimulus, windows, base, max(p.max_delay for p in paths),
                              label=label)
    moves = {d["seq"]: d["move"] for d, _ in windows}
    report.check(any(moves.values()), f"{label}no schedule move under sampling drift")
    tx_by_key = {(s.frame, s.index): s for s in stimulus.symbols}
    desc_by_seq = {d["seq"]: d for d, _ in windows}
    weights = {m.seq: m.weights for m in report.model_symbols}
    reference = rx_float.WindowReceiver((1 << num_ant) - 1, HDL["RV_CE_TF_SHIFT"]).run(
        real_windows(stimulus, windows, base), weights)
    evms = {}
    wrong = total = float_wrong = 0
    for out in delivered:
        desc = desc_by_seq.get(out.seq)
        if desc is None:
            continue
        sym = tx_by_key.get(((desc["frame"] - base) & 0xFFFF, desc["sym"]))
        if sym is None:
            continue
        z = np.array([scenario.symbol_mode_value(b.data) for b in out.beats])
        if z.size == sym.points.size:
            evms[out.seq] = rx_float.evm_db(z, sym.points)
            wrong += np.count_nonzero(rx_float.slice_points(z, sym.cfg.bits) != sym.points)
            total += z.size
            if out.seq in reference:
                float_wrong += np.count_nonzero(
                    rx_float.slice_points(reference[out.seq], sym.cfg.bits) != sym.points)
    # Sliced symbol-mode values are the decisions here, held to the float
    # chain's own count as in hold_to_float.
    allow = 0 if float_wrong == 0 else float_wrong + FLOAT_MARGIN * total
    report.note(f"{label}sliced values off their transmitted points: {wrong} of {total}, "
                f"float chain {float_wrong}")
    report.check(total > 0 and wrong <= allow,
                 f"{label}{wrong} of {total} sliced symbol-mode values differ from the "
                 f"transmitted points, float chain {float_wrong}")
    moved = [evms[s] for s in evms if moves.get(s)]
    still = [evms[s] for s in evms if not moves.get(s)]
    if report.check(bool(moved) and bool(still), f"{label}no symbols on both sides of a move"):
        worst = max(moved)
        frame_of_worst = next((desc_by_seq[s]["frame"] - base) & 0xFFFF for s in evms
                              if moves.get(s) and evms[s] == worst)
        report.note(f"{label}EVM against the transmitted points: median "
                    f"{np.median(still):.1f} dB, worst after a move {worst:.1f} dB in frame "
                    f"{frame_of_worst}, {len(moved)} symbols after a move")
        report.check(worst <= np.median(still) + 3.0,
                     f"{label}EVM after a move {worst:.1f} dB, median {np.median(still):.1f} dB")
    return report.failures


# Four realizations per build, each sign of the offset on two channel and
# data seeds, and other seeds on each build.

DRIFT_MOVE_CASES = {2: ((81, 400e-6), (82, -400e-6), (83, -400e-6), (84, 400e-6)),
                    4: ((85, 400e-6), (86, -400e-6), (87, -400e-6), (88, 400e-6))}


@cocotb.test()
async def drift_schedule_moves(dut):
    """400 ppm either way at N 256, QPSK, K 16: EVM after a move within 3 dB of the median."""
    failures = []
    for seed, drift in DRIFT_MOVE_CASES[int(dut.NUM_ANT.value)]:
        failures += await drift_moves_case(dut, seed, drift,
                                           f"seed {seed} {drift * 1e6:+.0f} ppm: ")
    scenario.finish(failures)


async def drift_case(dut, cfg, frames, drift, label):
    harness = await start(dut)
    report = Report(dut._log)
    num_ant = harness.num_ant
    ant_en = (1 << num_ant) - 1
    rng = np.random.default_rng(cfg.n + 101)
    stimulus = scenario.build([cfg] * frames, num_ant, list(range(num_ant)),
                              paths=scenario.flat_gains(rng, num_ant), drift=drift,
                              seed=cfg.n + 101)
    settings = await setup(harness, cfg, ant_en, dc_shift=DC_SHIFT_STRICT)
    stats = await play(harness, stimulus)
    windows, delivered, _ = collect(harness, report)
    check_stats(report, stats)
    scenario.compare_chain(report, windows, delivered, settings, label)
    scenario.check_reports(report, harness.reports(), windows, label)

    # first demodulated frame within the float chain's count plus 0.5 %, later frames exact
    base = scenario.demodulated(windows)[0][0]["frame"] - 1 if windows else 0
    real = real_windows(stimulus, windows, base)
    weights = {m.seq: m.weights for m in report.model_symbols}
    floats = rx_float.WindowReceiver(ant_en, HDL["RV_CE_TF_SHIFT"]).run(real, weights)
    tx_by_key = {(s.frame, s.index): s for s in stimulus.symbols}
    frame_of = {d["seq"]: (d["frame"] - base) & 0xFFFF for d, _ in real}
    sym_of = {d["seq"]: tx_by_key.get((frame_of[d["seq"]], d["sym"]))
              for d, _ in scenario.demodulated(real) if d["sym"]}
    counts = {}
    for out in delivered:
        sym = sym_of.get(out.seq)
        if sym is None or any(u["abort"] for u in out.users):
            continue
        llr = np.array([scenario.llr_values(b.data, sym.cfg.bits)
                        for b in out.beats]).reshape(-1)
        row = counts.setdefault(frame_of[out.seq], [0, 0, 0, 0])
        if not report.check(llr.size == sym.bits.size,
                            f"{label}seq {out.seq}: {llr.size} soft bits for {sym.bits.size}"):
            continue
        # a zero soft bit carries no decision and counts as wrong
        row[0] += int(np.count_nonzero((llr <= 0) & (sym.bits == 0))
                      + np.count_nonzero((llr >= 0) & (sym.bits == 1)))
        row[1] += int(np.count_nonzero(llr == 0))
        row[2] += llr.size
        if out.seq in floats:
            row[3] += int(np.count_nonzero(rx_float.hard_bits(
                rx_float.maxlog_llr(floats[out.seq], 1.0, sym.cfg.bits)) != sym.bits))
    report.note(f"{label}per frame (wrong, zero, soft bits, float chain wrong): "
                f"{dict(sorted(counts.items()))}")
    allow = 0.0
    if report.check(1 in counts and len(counts) >= frames - 1,
                    f"{label}frames delivered {sorted(counts)}"):
        wrong, _, total, float_wrong = counts[1]
        allow = float_wrong + FLOAT_MARGIN * total
        report.check(wrong <= allow, f"{label}first frame: {wrong} of {total} decisions "
                     f"wrong, float chain {float_wrong}")
        later = [(frame, row[0]) for frame, row in sorted(counts.items()) if frame > 1]
        report.check(all(count == 0 for _, count in later),
                     f"{label}wrong decisions after the first frame: {later}")
    # window labels and the whole run, which can hold no more than the first frame's allowance
    every = sum(row[2] for row in counts.values())
    scenario.check_against_tx(report, stimulus, windows, delivered, scenario.llr_values,
                              label=label, allow_errors=allow / every if every else 0.0,
                              check_zeros=False)
    return report.failures


@cocotb.test()
async def drift_converged_from_lock(dut):
    """5 ppm sampling offset, noiseless, 1024-QAM: first frame near the float chain, then exact."""
    cases = [(Config(n=256, l=32, b=16, d=12, bits=10, k=8), 4)]
    if int(dut.LOG2_NMAX.value) >= 12:
        cases.append((Config(n=4096, l=512, b=16, d=12, bits=10, k=2), 4))
    failures = []
    for cfg, frames in cases:
        failures += await drift_case(dut, cfg, frames, 5e-6, f"N{cfg.n}: ")
    scenario.finish(failures)


# -----------------------------------------------------------------------------
# Delay spread against the channel
# -----------------------------------------------------------------------------


@cocotb.test()
async def delay_spread_high_snr(dut):
    """30 dB, two paths 87 samples apart: reported spread in [D_ref, D_ref + B]."""
    harness = await start(dut)
    report = Report(dut._log)
    cfg = Config(n=1024, l=256, b=16, d=12, bits=4, k=8)
    num_ant = harness.num_ant
    ant_en = (1 << num_ant) - 1
    rng = np.random.default_rng(111)
    # Equal paths at 0 and 87 put the ISI end off the B/2 grid. The subblock
    # at 80 holds seven samples of the strong echo, which keeps its squared
    # coefficient near 0.6, well below the default threshold of 0.75.
    paths = []
    for _ in range(num_ant):
        phases = np.exp(2j * np.pi * rng.uniform(size=2))
        paths.append(channel.Multipath(np.array([0, 87]), np.sqrt(0.5) * phases))
    d_ref = max(p.residual_delay(10 ** -1.3) for p in paths)
    stimulus = scenario.build([cfg] * 5, num_ant, list(range(num_ant)), paths=paths,
                              snr=30.0, seed=111)
    settings = await setup(harness, cfg, ant_en)
    stats = await play(harness, stimulus)
    windows, delivered, _ = collect(harness, report)
    check_stats(report, stats)
    scenario.compare_chain(report, windows, delivered, settings)
    decoded = scenario.check_reports(report, harness.reports(), windows)
    base = hold_to_float(report, stimulus, windows, delivered, ant_en)
    if base is not None:
        # The average of M symbols has filled once a frame of K + 1 >= M + 2
        # symbols has passed, so frames 2 to 4 are judged.
        judged = {d["seq"] for d, _ in windows if ((d["frame"] - base) & 0xFFFF) in (2, 3, 4)}
        spreads = [r["spread"] for r in decoded if r["seq"] in judged]
        outside = [d for d in spreads if not d_ref <= d <= d_ref + cfg.b]
        report.note(f"D_ref {d_ref}: {len(spreads)} spreads judged, values "
                    f"{sorted(set(spreads))}")
        report.check(len(spreads) >= 3 * (cfg.k + 1) - 1, f"only {len(spreads)} reports judged")
        report.check(not outside, f"{len(outside)} of {len(spreads)} delay spreads outside "
                                  f"[{d_ref}, {d_ref + cfg.b}], first {outside[:3]}")
    report.done()


def echo_paths(rng, count, main_delay, echo_delay):
    """A main path and an echo 3 dB weaker, per antenna."""
    out = []
    for _ in range(count):
        main = np.exp(2j * np.pi * rng.uniform())
        echo = np.sqrt(0.5) * np.exp(2j * np.pi * rng.uniform())
        out.append(channel.Multipath(np.array([main_delay, echo_delay]), np.array([main, echo])))
    return out


@cocotb.test()
async def delay_spread_at_prefix_end(dut):
    """ISI end inside, past and, after a delay step, at the prefix end: spread L where due."""
    harness = await start(dut)
    report = Report(dut._log)
    cfg = Config(n=256, l=64, b=8, d=12, bits=2, k=8)
    num_ant = harness.num_ant
    ant_en = (1 << num_ant) - 1
    echo, late, step = 40, 80, 28
    average = HDL["RV_SBC_AVG"]

    # Frames 0 to 2: echo at 40, inside the prefix. Frames 3 and 4: echo at
    # 80, past the prefix end, so no subblock is ISI-free. Frames 5 to 7: the
    # first channel delayed by 28, so the schedule is 28 samples early and
    # the ISI end it measures lies past the prefix end.
    configs = [cfg] * 8
    rng = np.random.default_rng(151)
    first = echo_paths(rng, num_ant, 0, echo)
    beyond = [channel.Multipath(np.array([0, late]), p.taps) for p in first]
    delayed = [channel.Multipath(p.delays + step, p.taps) for p in first]
    stimulus = scenario.build(configs, num_ant, list(range(num_ant)), paths=first, seed=151,
                              switches=[(3 * cfg.frame_len, beyond),
                                        (5 * cfg.frame_len, delayed)])
    settings = await setup(harness, cfg, ant_en)
    stats = await play(harness, stimulus)
    windows, delivered, tail = collect(harness, report)
    report.check(not tail.beats, f"{len(tail.beats)} beats after the last TLAST")
    check_stats(report, stats)
    report.note(f"{stats['PRE_MISS']} preambles missed while locked")
    scenario.compare_chain(report, windows, delivered, settings)
    decoded = scenario.check_reports(report, harness.reports(), windows)
    await check_counts(report, harness, windows, delivered)
    base = hold_to_float(report, stimulus, windows, delivered, ant_en)
    if base is None:
        report.done()

    # Schedule error of each windowed symbol: true prefix start minus the
    # scheduled one, from the reported window timing and the window found
    # in the received signal.
    order = {(s.frame, s.index): n for n, s in enumerate(stimulus.symbols)}
    switch_b = order[(3, 0)]
    switch_c = order[(5, 0)]
    timing = {r["seq"]: r["timing"] for r in decoded}
    early = {}
    for desc, offset in scenario.window_offsets(stimulus, windows, base):
        if desc["seq"] in timing:
            delay = step if (desc["frame"] - base) & 0xFFFF >= 5 else 0
            early[desc["seq"]] = timing[desc["seq"]] - cfg.l - offset + delay

    # FLAG_NOISI of a window placed in the no-ISI state comes with its
    # descriptor, so only a flag that the descriptor lacks is the estimate's
    noisi = 1 << HDL["FLAG_NOISI"]
    placed = {d["seq"]: d["flags"] & noisi for d, _ in windows}
    own = {r["seq"]: r["flags"] & noisi and not placed.get(r["seq"]) for r in decoded}
    inside, beyond_l, at_end, measured_l = [], [], [], []
    for r in decoded:
        frame = (r["frame"] - base) & 0xFFFF
        position = order.get((frame, r["sym"]))
        if position is None or r["flags"] & (1 << HDL["FLAG_ABORT"]):
            continue
        # the correlator averages the last M symbols, so the M - 1 after a
        # change see both channels
        if frame == 2 and r["seq"] in early:
            inside.append(r)
        elif switch_b + average - 1 <= position < switch_c:
            beyond_l.append(r)
        elif position >= switch_c + average - 1 and r["seq"] in early:
            # a subblock with half its samples in the ISI can still pass
            if early[r["seq"]] + echo >= cfg.l + cfg.b // 2:
                at_end.append(r)
        if r["demod"] and not r["flags"] & noisi and r["spread"] == cfg.l:
            measured_l.append(r)

    bad = [(r["seq"], r["spread"], r["flags"]) for r in inside
           if own[r["seq"]]
           or not early[r["seq"]] + echo - cfg.b <= r["spread"]
           <= early[r["seq"]] + echo + cfg.b]
    report.check(bool(inside) and not bad,
                 f"echo at {echo}: {len(bad)} of {len(inside)} reports flagged or with a spread "
                 f"off the ISI end, first (seq, spread, flags) {bad[:3]}")
    bad = [(r["seq"], r["spread"], r["flags"]) for r in beyond_l
           if not r["flags"] & noisi or r["spread"] != cfg.l]
    report.check(bool(beyond_l) and not bad,
                 f"echo at {late}: {len(bad)} of {len(beyond_l)} reports without FLAG_NOISI "
                 f"and spread L, first (seq, spread, flags) {bad[:3]}")
    bad = [(r["seq"], r["spread"], r["flags"], early[r["seq"]]) for r in at_end
           if own[r["seq"]] or r["spread"] != cfg.l]
    report.check(bool(at_end) and not bad,
                 f"schedule {step} early: {len(bad)} of {len(at_end)} reports with the ISI end "
                 f"at or past the prefix end flagged or below L, first (seq, spread, flags, "
                 f"early) {bad[:3]}")
    report.note(f"{len(inside)}, {len(beyond_l)} and {len(at_end)} reports judged, "
                f"{len(measured_l)} measured spreads equal to L; schedule early by "
                f"{sorted(set(early.values()))}")
    report.check(bool(measured_l), "no report measures a spread equal to L")
    report.done()


# -----------------------------------------------------------------------------
# Signal loss
# -----------------------------------------------------------------------------


def split_runs(windows):
    """Windows grouped into lock periods.

    Seqs count issued regions and run on across a loss of lock, and a lock
    frame's symbols are windowed only as far as they are tracking-only, so a
    lock period ends where consecutive windows are not consecutive seqs.
    """
    runs = []
    for desc, samples in windows:
        if not runs or ((desc["seq"] - runs[-1][-1][0]["seq"]) & 0xFFFF) != 1:
            runs.append([])
        runs[-1].append((desc, samples))
    return runs


@cocotb.test()
async def signal_loss_reacquisition(dut):
    """Input lost in mid-frame: lock lost, symbols in flight delivered, new lock."""
    harness = await start(dut)
    report = Report(dut._log)
    cfg = Config(n=256, l=32, b=16, d=12, bits=4, k=6)
    frames = 9
    num_ant = harness.num_ant
    rng = np.random.default_rng(91)
    stimulus = scenario.build([cfg] * frames, num_ant, list(range(num_ant)),
                              paths=scenario.flat_gains(rng, num_ant), snr=35.0, seed=91)
    # silence from the middle of frame 3 to the middle of frame 5
    silence = 4 * (stimulus.lead + 3 * cfg.frame_len + cfg.frame_len // 2)
    resume = 4 * (stimulus.lead + 5 * cfg.frame_len + cfg.frame_len // 2)
    stimulus.strobes.i[silence:resume] = 0
    stimulus.strobes.q[silence:resume] = 0
    settings = await setup(harness, cfg, (1 << num_ant) - 1)
    stats = await play(harness, stimulus)
    windows, delivered, tail = collect(harness, report)
    report.note(f"statistics: {stats}")
    report.check(stats["LOCK_LOST"] >= 1, "lock was not lost when the input stopped")
    report.check(stats["LOCK_ACQ"] == 2, f"lock acquired {stats['LOCK_ACQ']} times, expected 2")
    report.check(stats["OVF"] == 0 and stats["OB_DROP"] == 0, "overflow or drop")
    report.check(Harness.field(stats["STATUS"], "STATUS", "LOCK") == 1, "not locked at the end")
    report.check(not tail.beats, "a packet was left open")
    scenario.compare_chain(report, windows, delivered, settings)
    scenario.check_reports(report, harness.reports(), windows)
    await check_counts(report, harness, windows, delivered)
    runs = split_runs(windows)
    report.check(len(runs) == 2, f"{len(runs)} lock periods in the windows, expected 2")
    if len(runs) == 2:
        # Symbols windowed after the input stopped carry no signal, so the
        # first period is judged up to the silence only.
        first_run, second_run = runs
        base = scenario.demodulated(first_run)[0][0]["frame"] - 1
        ends = {(s.frame, s.index): stimulus.lead + s.end for s in stimulus.symbols}
        before = [(d, x) for d, x in first_run
                  if ends.get(((d["frame"] - base) & 0xFFFF, d["sym"]), 0) <= silence // 4]
        frames_seen = []
        for run, first_frame in ((before, 1), (second_run, None)):
            seqs = {d["seq"] for d, _ in run}
            out = [d for d in delivered if d.seq in seqs]
            run_base = hold_to_float(report, stimulus, run, out, (1 << num_ant) - 1,
                                     first_frame=first_frame, at_most=0.01)
            if run_base is not None:
                frames_seen.append(sorted({(d["frame"] - run_base) & 0xFFFF
                                           for d, _ in scenario.demodulated(run)}
                                          & set(range(frames))))
        report.note(f"demodulated frames per lock period: {frames_seen}")
        if len(frames_seen) == 2:
            report.check(frames_seen[0][0] == 1, "the first lock did not demodulate frame 1")
            report.check(frames_seen[1][0] == 7 and frames_seen[1][-1] == frames - 1,
                         f"after the loss frames {frames_seen[1]} demodulated, expected 7 on")
    report.done()


# -----------------------------------------------------------------------------
# DC offset
# -----------------------------------------------------------------------------

# Front-end offsets as fractions of full scale, one per antenna, and the value
# that antenna 1 steps to in lock, in the middle of the frame DC_STEP_FRAME
# frames after the first settling in lock
DC_OFFSETS = (0.030 + 0.012j, -0.040 + 0.020j, 0.020 - 0.035j, -0.015 - 0.045j)
DC_STEP_ANTENNA = 1
DC_STEP_VALUE = 0.035 + 0.015j
DC_STEP_FRAME = 2
FULL_SCALE = 1 << 15

# Step of the two step cases, 5 % of full scale on antenna DC_STEP_ANTENNA of
# a front end without offset
DC_STEP_FIVE = 0.040 - 0.030j

# Search on noise once the offsets in the lead-in have settled, eight power
# windows at the reset value of PWR_LEN
DC_SEARCH_MARGIN = 8192

# Removal out of lock, min(k, 6), and the acquisition hold of 2N groups
DC_SEARCH_GEAR = 6
DC_HOLD_FFTS = 2

# Frames judged after every settling
DC_JUDGED_FRAMES = 3

# A symbol is judged once every offset change before it has settled to 1 %.
DC_SETTLED = 0.01

# Limits on the measured settling. A settled estimate still follows the
# signal's own content near DC, about rms·2^(-(s+1)/2), so the residual bound
# adds four times that to 1 % of the change, and the time constant is fitted
# only where the residual stays well above it. The window fit leaves the
# CORDIC and rounding error of a few LSBs.
DC_TAU_TOLERANCE = 0.10
DC_STEP_FIT_FLOOR = 0.05
DC_POWER_FIT_FLOOR = 4.0
DC_FIT_RMS = 4.0
DC_RESIDUAL_SIGMAS = 4.0

# Normalized correlation above which a window lies on the transmitted frames
DC_PLACED = 0.5


@dataclass
class DcRun:
    cfg: Config
    frames: int
    cfo: float
    tau: float
    settle: int
    gain: float
    search_tau: float
    search_settle: int
    search_gain: float
    stimulus: object
    clean: list
    offsets: list
    step_at: int
    step: float
    lock_at: int
    schedule: int

    @property
    def step_in_search(self):
        return self.step_at < self.stimulus.lead

    @property
    def step_settle(self):
        return self.search_settle if self.step_in_search else self.settle


def to_lsb(fraction):
    return np.rint(fraction.real * FULL_SCALE) + 1j * np.rint(fraction.imag * FULL_SCALE)


def dc_settling(shift):
    """Time constant and the groups to settle to DC_SETTLED at effective shift s."""
    gain = 2.0 ** -shift
    tau = -1.0 / np.log1p(-gain)
    return tau, int(np.ceil(np.log(DC_SETTLED) / np.log1p(-gain)))


def dc_search_shift(shift, cfg):
    """Effective shift of the DC removal while the receiver searches."""
    return min(shift, DC_SEARCH_GEAR) + cfg.n_code


def add_offsets(stimulus, offsets):
    """Adds one offset per sample to every antenna; returns the samples without it."""
    strobes = stimulus.strobes
    clean = []
    for antenna, offset in enumerate(offsets):
        cycles = np.flatnonzero(strobes.valid[:, antenna])
        clean.append(strobes.i[cycles, antenna] + 1j * strobes.q[cycles, antenna])
        strobes.i[cycles, antenna] += offset.real.astype(np.int64)
        strobes.q[cycles, antenna] += offset.imag.astype(np.int64)
    return clean


def dc_run(num_ant, shift, initial=DC_OFFSETS, step_value=DC_STEP_VALUE, in_search=False,
           spacings=0.3, k=16, step_after=None):
    """Frames after a lead-in of noise, one offset per antenna and one step.

    The first preamble (or a step in search) follows the acquisition hold or
    the settling from reset in search, whichever is longer, by two FFT
    lengths and DC_SEARCH_MARGIN groups. A step in search is followed by its
    settling and DC_SEARCH_MARGIN groups before the first preamble. After
    lock the removal steps up from the search gear to k in
    (2^k - 2^min(k, 6))·2^n groups, counted from the end of frame 0 where
    lock is declared, and symbols are judged from then on. A step in lock
    comes DC_STEP_FRAME frames later, or in the middle of the first frame
    that starts step_after groups or more after the end of frame 0.
    """
    cfg = Config(n=256, l=32, b=16, d=12, bits=8, k=k)
    effective = shift + cfg.n_code
    tau, settle = dc_settling(effective)
    search_effective = dc_search_shift(shift, cfg)
    search_tau, search_settle = dc_settling(search_effective)
    quiet = max(search_settle, DC_HOLD_FFTS * cfg.n) + 2 * cfg.n + DC_SEARCH_MARGIN
    schedule = ((1 << shift) - (1 << min(shift, DC_SEARCH_GEAR))) << cfg.n_code
    schedule_frames = -(-schedule // cfg.frame_len)
    settle_frames = -(-settle // cfg.frame_len)
    if in_search:
        lead = quiet + search_settle + DC_SEARCH_MARGIN
        frames = 1 + schedule_frames + DC_JUDGED_FRAMES
    else:
        lead = quiet
        step_frame = 1 + schedule_frames + DC_STEP_FRAME
        if step_after is not None:
            step_frame = 1 + -(-step_after // cfg.frame_len)
        frames = step_frame + 1 + settle_frames + DC_JUDGED_FRAMES
    # A carrier offset turns the residual DC into a tone between subcarriers
    # after the NCO, so a residual reaches the decisions next to DC instead
    # of staying in the unused DC bin.
    cfo = spacings / cfg.n
    rng = np.random.default_rng(171)
    stimulus = scenario.build([cfg] * frames, num_ant, list(range(num_ant)),
                              paths=scenario.flat_gains(rng, num_ant), snr=30.0, cfo=cfo,
                              lead=lead, seed=171)
    count = int(np.count_nonzero(stimulus.strobes.valid[:, 0]))
    step_at = quiet if in_search else lead + step_frame * cfg.frame_len + cfg.frame_len // 2
    offsets = [np.full(count, to_lsb(initial[a])) for a in range(num_ant)]
    before = offsets[DC_STEP_ANTENNA][0]
    offsets[DC_STEP_ANTENNA][step_at:] = to_lsb(step_value)
    clean = add_offsets(stimulus, offsets)
    return DcRun(cfg, frames, cfo, tau, settle, 2.0 ** -effective, search_tau, search_settle,
                 2.0 ** -search_effective, stimulus, clean, offsets, step_at,
                 abs(to_lsb(step_value) - before), lead + cfg.frame_len, schedule)


def place_windows(run, windows):
    """Transmitted symbol of every data window found in the input.

    A window is placed by its correlation with the offset-free input of
    antenna 0 over the whole run, at the symbol whose body start is nearest.
    Preambles repeat in every frame and are left out, as is a window that
    matches nowhere, such as one of a lock in the lead-in.
    """
    x = run.clean[0]
    n = run.cfg.n
    size = 1 << int(np.ceil(np.log2(x.size + n)))
    spectrum = np.fft.fft(x, size)
    energy = np.concatenate([[0.0], np.cumsum(np.abs(x) ** 2)])
    bodies = np.array([run.stimulus.lead + s.body_start for s in run.stimulus.symbols])
    placed = {}
    for desc, samples in windows:
        if not desc["sym"]:
            continue
        window = scenario.turned_back(samples[0], run.cfo)
        corr = np.abs(np.fft.ifft(spectrum * np.conj(np.fft.fft(window, size))))[: x.size - n]
        first = int(np.argmax(corr))
        norm = np.linalg.norm(window) * np.sqrt(energy[first + n] - energy[first])
        if norm and corr[first] / norm >= DC_PLACED:
            placed[desc["seq"]] = run.stimulus.symbols[int(np.argmin(np.abs(bodies - first)))]
    return placed


def window_start(run, sym, samples):
    """First sample of a window of a known symbol, and its normalized correlation."""
    n, l = run.cfg.n, run.cfg.l
    first = run.stimulus.lead + sym.body_start - 2 * l - 16
    segment = run.clean[0][max(first, 0): first + n + 3 * l + 32]
    window = scenario.turned_back(samples[0], run.cfo)
    corr = np.abs(np.correlate(segment, window, mode="valid"))
    best = int(np.argmax(corr))
    norm = np.linalg.norm(window) * np.linalg.norm(segment[best: best + n])
    return max(first, 0) + best, corr[best] / norm if norm else 0.0


def split_window(samples, clean, first, cfo):
    """Window without its DC, the DC at its centre and the fit residual, per antenna.

    The NCO turns the input and its DC alike at about -cfo. The window is
    fitted as the turned offset-free input under a slowly changing gain and
    phase, plus a turned DC that may drift linearly across the window.
    """
    n = samples.shape[1]
    u = (np.arange(n) - n / 2) / n
    tone = np.exp(-2j * np.pi * cfo * (np.arange(n) - n / 2))
    out = np.array(samples, dtype=complex)
    dc = np.zeros(samples.shape[0])
    rms = np.zeros(samples.shape[0])
    for antenna in range(samples.shape[0]):
        x = clean[antenna][first: first + n] * tone
        basis = np.column_stack([x, u * x, u * u * x, tone, u * tone])
        coef, *_ = np.linalg.lstsq(basis, out[antenna], rcond=None)
        rms[antenna] = np.sqrt(np.mean(np.abs(out[antenna] - basis @ coef) ** 2))
        out[antenna] -= basis[:, 3:] @ coef[3:]
        dc[antenna] = abs(coef[3])
    return out, dc, rms


def fit_time_constant(times, values, power=False):
    """Time constant of an exponential decay through (time, magnitude or power)."""
    slope = np.polyfit(np.asarray(times, float), np.log(values), 1)[0]
    return (-2.0 if power else -1.0) / slope if slope < 0 else float("inf")


async def poll_lead_in(harness, lead, window):
    """IN_PWR of every antenna and the lock count for each power window of the lead-in.

    A window's result is read in the middle of the next window, where it is
    certain to be the one shown.
    """
    dut = harness.dut
    while not int(dut.player_busy.value):
        await ClockCycles(dut.clk, 4)
    readings = {}
    for index in range(lead // window):
        middle = 4 * ((index + 1) * window + window // 2)
        position = int(dut.player_position.value)
        if position < middle:
            await ClockCycles(dut.clk, middle - position)
        values = [await harness.read("IN_PWR", a) for a in range(harness.num_ant)]
        locks = await harness.statistic("LOCK_ACQ")
        if int(dut.player_position.value) < 4 * (index + 2) * window - 256:
            readings[index] = (values, locks)
    return readings


def lead_in_changes(run):
    """Offset changes settling in the lead-in as (antenna, sample, size, end sample)."""
    lead = run.stimulus.lead
    changes = []
    for antenna, offset in enumerate(run.offsets):
        if abs(offset[0]):
            stepped = antenna == DC_STEP_ANTENNA and run.step_in_search
            changes.append((antenna, 0, abs(offset[0]), run.step_at if stepped else lead))
    if run.step_in_search:
        changes.append((DC_STEP_ANTENNA, run.step_at, run.step, lead))
    return changes


def check_dc_lead_in(report, run, readings, window):
    """Settling in search on the power of the noise lead-in; no lock there.

    A window that starts once a change has settled must read no more than its
    offset-free power with a residual of DC_SETTLED of the change plus the
    estimate's own wobble on the noise, taken at full correlation.
    """
    lead = run.stimulus.lead
    for antenna, start, size, end in lead_in_changes(run):
        clean = run.clean[antenna]
        floor = np.mean(np.abs(clean[:lead]) ** 2)
        wobble = np.sqrt(floor * run.search_gain / (2 - run.search_gain))
        residual = DC_SETTLED * size + DC_RESIDUAL_SIGMAS * wobble
        label = (f"antenna {antenna} " + ("from reset" if start == 0 else
                                          f"after the step at sample {start:,}"))
        times, values, high = [], [], []
        for index, (reading, _) in sorted(readings.items()):
            first = index * window
            if first < start or first + window > end:
                continue
            middle = first + window / 2 - start
            if size ** 2 * (1 - run.search_gain) ** (2 * middle) >= DC_POWER_FIT_FLOOR * floor:
                times.append(middle)
                values.append(max(reading[antenna] - floor, 1.0))
            if first >= start + run.search_settle:
                power = np.mean(np.abs(clean[first: first + window]) ** 2)
                bound = power + residual ** 2 + 2 * np.sqrt(power) * residual
                if reading[antenna] > bound:
                    high.append((index, reading[antenna], round(bound)))
        report.check(not high, f"{label}: {len(high)} power windows after the settling read "
                               f"above the noise with {residual:.0f} LSB of residual DC, first "
                               f"(window, IN_PWR, bound) {high[:3]}")
        if len(times) < 8:
            report.note(f"{label}: the change stays above the noise for {len(times)} power "
                        "windows, too few to fit its time constant")
            continue
        measured = fit_time_constant(times, values, power=True)
        report.note(f"{label}: time constant {measured:,.0f} groups over {len(times)} power "
                    f"windows, IN_PWR {values[0] + floor:,.0f} falling to "
                    f"{values[-1] + floor:,.0f}, noise {floor:,.0f}")
        report.check(abs(measured / run.search_tau - 1) <= DC_TAU_TOLERANCE,
                     f"{label}: time constant {measured:,.0f} groups, specified "
                     f"{run.search_tau:,.0f}")

    # The preamble of frame 0 starts after the lead-in, so a lock counted in
    # it was found on the decaying offset in noise. A window's count is read
    # half a window after its end, and the preamble cannot be found before
    # N groups into it, so later readings are left out.
    locked = [index for index, (_, locks) in sorted(readings.items())
              if locks and (index + 1) * window + window // 2 < lead + run.cfg.n]
    sample = (locked[0] + 1) * window + window // 2 if locked else 0
    if locked:
        noise = np.sqrt(np.mean([np.mean(np.abs(c[:lead]) ** 2) for c in run.clean]))
        residual = [abs(o[0]) * (1 - run.search_gain) ** sample for o in run.offsets]
        since = sample
        if run.step_in_search and sample > run.step_at:
            since = sample - run.step_at
            residual[DC_STEP_ANTENNA] = run.step * (1 - run.search_gain) ** since
        report.note(f"lock counted by sample {sample:,} of the lead-in, "
                    f"{since / run.search_tau:.2f} time constants after "
                    f"{'the step' if since < sample else 'reset'}, residual DC predicted "
                    f"{np.round(residual).tolist()} LSB, noise {noise:.0f} LSB rms per antenna")
    if run.step_in_search:
        before = max([locks for index, (_, locks) in readings.items()
                      if (index + 1) * window <= run.step_at], default=0)
        report.note(f"locks counted in the lead-in: {before} before the step, "
                    f"{max([0] + [locks for _, locks in readings.values()]) - before} after it")
    report.check(not locked, f"lock acquired in the lead-in before sample {sample:,}, where "
                             "only noise and the settling offsets are present")


def check_locked_step(report, run, residual):
    """Time constant and settling of a step while locked, on the window residuals."""
    n, step_at = run.cfg.n, run.step_at
    times, values = [], []
    crossings = {}
    for first, dc in sorted(residual.values(), key=lambda item: item[0]):
        if first < step_at:
            continue
        elapsed = first + n / 2 - step_at
        for fraction in (np.exp(-1), 0.1, DC_SETTLED):
            if fraction not in crossings and dc[DC_STEP_ANTENNA] <= fraction * run.step:
                crossings[fraction] = elapsed
        if (1 - run.gain) ** elapsed >= DC_STEP_FIT_FLOOR:
            times.append(elapsed)
            values.append(dc[DC_STEP_ANTENNA])
    if report.check(len(times) >= 8, f"{len(times)} windows to fit the settling after the step"):
        measured = fit_time_constant(times, values)
        report.note(f"antenna {DC_STEP_ANTENNA} after the step of {run.step:.0f} LSB: time "
                    f"constant {measured:,.0f} groups over {len(times)} windows, residual "
                    f"{values[0]:.0f} LSB falling to {values[-1]:.0f}")
        report.check(abs(measured / run.tau - 1) <= DC_TAU_TOLERANCE,
                     f"time constant {measured:,.0f} groups after the step, "
                     f"specified {run.tau:,.0f}")
    for fraction, label in ((np.exp(-1), "1/e"), (0.1, "10 %"), (DC_SETTLED, "1 %")):
        predicted = np.log(fraction) / np.log1p(-run.gain)
        seen = crossings.get(fraction)
        report.note(f"step residual below {label}: specified after {predicted:,.0f} groups, "
                    f"measured {'never' if seen is None else f'{seen:,.0f}'}")
    report.check(DC_SETTLED in crossings, f"the step never settled to {DC_SETTLED:.0%}")


def note_carried(report, run, residual, power):
    """Residual DC of the first window of the lock and of the first once the
    removal has reached k, in dB of the power of one used subcarrier.

    Out of lock the estimate follows the signal near DC, and lock keeps it
    while the schedule steps the gear up, so the first windows of a lock
    carry it.
    """
    ordered = sorted((item for item in residual.values()
                      if run.step_in_search or item[0] + run.cfg.n <= run.step_at),
                     key=lambda item: item[0])
    reached = [item for item in ordered if item[0] >= run.lock_at + run.schedule]
    if not ordered or not reached:
        return
    used = 2 * (13 * run.cfg.n // 32)
    for antenna in range(len(run.clean)):
        share = power[antenna] / used
        first, later = ordered[0][1][antenna], reached[0][1][antenna]
        report.note(f"antenna {antenna}: residual DC {first:.0f} LSB "
                    f"({10 * np.log10(max(first, 0.1) ** 2 / share):+.1f} dB of one subcarrier) "
                    f"in the first window of the lock, {later:.0f} LSB "
                    f"({10 * np.log10(max(later, 0.1) ** 2 / share):+.1f} dB) in the first "
                    f"at gear k, {reached[0][0] - ordered[0][0]:,} groups later")


def check_dc_windows(report, run, windows, delivered, ant_en):
    """Settling after the step and decisions after settling, against the float chain."""
    cfg, n, step_at = run.cfg, run.cfg.n, run.step_at
    settle = run.lock_at + run.schedule
    num_ant = len(run.clean)
    placed = place_windows(run, windows)

    # Lock periods on the transmitted frames
    tx_by_key = {(sym.frame, sym.index): sym for sym in run.stimulus.symbols}
    periods, off, unplaced = [], [], []
    for period in split_runs(windows):
        votes = [(d["frame"] - placed[d["seq"]].frame) & 0xFFFF for d, _ in period
                 if d["seq"] in placed and placed[d["seq"]].index == d["sym"]]
        if not votes:
            off.append((period[0][0]["seq"], period[-1][0]["seq"], len(period)))
            continue
        base = max(set(votes), key=votes.count)
        on = []
        for desc, samples in period:
            sym = tx_by_key.get(((desc["frame"] - base) & 0xFFFF, desc["sym"]))
            if sym is None:
                continue
            first, score = window_start(run, sym, samples)
            if score < DC_PLACED:
                unplaced.append(desc["seq"])
                continue
            on.append((desc, samples, sym, first))
        wrong = [(d["seq"], d["sym"], placed[d["seq"]].index) for d, _, sym, _ in on
                 if d["seq"] in placed and placed[d["seq"]] is not sym]
        report.check(not wrong, f"{len(wrong)} windows labelled off the symbol they hold, "
                                f"first (seq, label, symbol) {wrong[:3]}")
        first_frame = min((sym.frame for d, _, sym, _ in on if not scenario.is_train(d)),
                          default=None)
        periods.append((base, first_frame, on))
    report.note(f"{len(periods)} lock periods on the transmitted frames, "
                f"{len(off)} off them (first seq, last seq, windows) {off}")
    report.check(not off, f"{len(off)} lock periods placed no window on the transmitted frames")
    report.check(not unplaced, f"{len(unplaced)} windows of the transmitted frames not found "
                               f"in the input, first seqs {unplaced[:3]}")
    if not report.check(bool(periods), "no lock period on the transmitted frames"):
        return

    # Windows without DC. The lower gears of the schedule act as a high-pass
    # that turns the subcarriers next to DC, so a window is the input plus a
    # DC only once the removal has reached k.
    free, residual = [], {}
    worst_rms, geared_rms = np.zeros(num_ant), np.zeros(num_ant)
    for _, _, on in periods:
        free.append([])
        for desc, samples, _, first in on:
            samples_free, dc, rms = split_window(samples, run.clean, first, run.cfo)
            free[-1].append((desc, samples_free))
            residual[desc["seq"]] = (first, dc)
            if first < step_at < first + n:
                rms[DC_STEP_ANTENNA] = 0.0
            if first >= run.lock_at + run.schedule:
                worst_rms = np.maximum(worst_rms, rms)
            else:
                geared_rms = np.maximum(geared_rms, rms)
    report.note(f"window fit residual per antenna, worst {np.round(worst_rms, 2).tolist()} "
                f"LSB rms at gear k, {np.round(geared_rms, 2).tolist()} before")
    report.check(worst_rms.max() <= DC_FIT_RMS,
                 f"a window departs by {worst_rms.max():.1f} LSB rms from the input plus a DC")

    # Settling after the step
    if run.step_in_search:
        report.note(f"the step settled in search, {run.stimulus.lead - step_at:,} groups "
                    "before the first preamble")
    else:
        check_locked_step(report, run, residual)

    # Estimate carried into lock
    lead = run.stimulus.lead
    power = [np.mean(np.abs(c[lead:lead + run.frames * cfg.frame_len]) ** 2) for c in run.clean]
    wobble = [np.sqrt(p * run.gain / (2 - run.gain)) for p in power]
    note_carried(report, run, residual, power)

    # Judged symbols
    judged, early, unsettled, high = set(), [], [], []
    worst = np.zeros(num_ant)
    for _, _, on in periods:
        for desc, _, _, _ in on:
            if not desc["sym"] or scenario.is_train(desc):
                continue
            first, dc = residual[desc["seq"]]
            if first < settle:
                early.append(desc["seq"])
                continue
            if first < step_at + run.step_settle and first + n > step_at:
                unsettled.append(desc["seq"])
                continue
            judged.add(desc["seq"])
            for antenna in range(num_ant):
                change = (run.step if antenna == DC_STEP_ANTENNA and first >= step_at
                          else abs(run.offsets[antenna][0]))
                bound = DC_SETTLED * change + DC_RESIDUAL_SIGMAS * wobble[antenna]
                if dc[antenna] > bound:
                    high.append((desc["seq"], antenna, round(dc[antenna]), round(bound)))
                worst[antenna] = max(worst[antenna], dc[antenna])
    report.note(f"{len(early)} data windows excluded before the removal reached k after lock "
                f"(start before sample {settle:,})")
    if unsettled:
        report.note(f"{len(unsettled)} data windows excluded from the step to its settling "
                    f"(samples {step_at - n + 1:,} to {step_at + run.step_settle - 1:,}), seqs "
                    f"{min(unsettled)} to {max(unsettled)}")
    report.note(f"residual DC on judged windows, worst per antenna {np.round(worst).tolist()} "
                f"LSB, signal's own share {np.round(wobble, 1).tolist()} LSB rms")
    report.check(not high, f"{len(high)} judged windows keep a residual DC above "
                           f"{DC_SETTLED:.0%} of the offset change, first (seq, antenna, LSB, "
                           f"bound) {high[:3]}")

    # Decisions against the float chain without DC
    weights = {m.seq: m.weights for m in report.model_symbols}
    rows = {side: [0, 0, 0, 0] for side in ("before the step", "after settling", "excluded")}
    per_frame = {}
    kept = []
    for (base, first_frame, on), period_free in zip(periods, free):
        floats = rx_float.WindowReceiver(ant_en, HDL["RV_CE_TF_SHIFT"]).run(period_free, weights)
        # the float chain on the windows as captured tells DC effects from others
        captured = rx_float.WindowReceiver(ant_en, HDL["RV_CE_TF_SHIFT"]).run(
            [(d, x) for d, x, _, _ in on], weights)
        symbols = {d["seq"]: sym for d, _, sym, _ in on}
        kept.append([])
        for out in delivered:
            if out.seq not in symbols or out.seq not in floats or out.seq not in captured:
                continue
            if any(u["abort"] for u in out.users):
                continue
            sym = symbols[out.seq]
            llr = np.array([scenario.llr_values(b.data, sym.cfg.bits)
                            for b in out.beats]).reshape(-1)
            if not report.check(llr.size == sym.bits.size,
                                f"seq {out.seq}: {llr.size} soft bits for {sym.bits.size}"):
                continue
            # a zero soft bit carries no decision and counts as wrong
            counts = (int(np.count_nonzero((llr <= 0) & (sym.bits == 0))
                          + np.count_nonzero((llr >= 0) & (sym.bits == 1))),
                      int(np.count_nonzero(rx_float.hard_bits(
                          rx_float.maxlog_llr(floats[out.seq], 1.0, sym.cfg.bits))
                          != sym.bits)),
                      llr.size,
                      int(np.count_nonzero(rx_float.hard_bits(
                          rx_float.maxlog_llr(captured[out.seq], 1.0, sym.cfg.bits))
                          != sym.bits)))
            side = ("excluded" if out.seq not in judged else "after settling"
                    if residual[out.seq][0] >= step_at else "before the step")
            for row in (rows[side], per_frame.setdefault(sym.frame, [0, 0, 0, 0])):
                for column, value in enumerate(counts):
                    row[column] += value
            if out.seq in judged:
                kept[-1].append(out)
    columns = "wrong, float chain without DC wrong, soft bits, float chain with DC wrong"
    report.note(f"decisions per frame ({columns}): {dict(sorted(per_frame.items()))}")
    report.note(f"decisions ({columns}): {rows}")
    sides = ["after settling"] if run.step_in_search else ["before the step", "after settling"]
    judged_rows = [rows[side] for side in sides]
    wrong, float_wrong, total, _ = np.sum(judged_rows, axis=0).tolist()
    report.check(all(row[2] for row in judged_rows), "no judged symbol on one side of the step")
    allow = float_wrong + FLOAT_MARGIN * total
    report.check(total > 0 and wrong <= allow,
                 f"{wrong} of {total} decisions wrong after settling, float chain without DC "
                 f"{float_wrong}")

    # Labels and window positions of every period
    for (base, first_frame, on), out in zip(periods, kept):
        label = f"lock from frame {first_frame}: "
        pairs = [(d, x) for d, x, _, _ in on]
        if out and first_frame is not None:
            scenario.check_against_tx(report, run.stimulus, pairs, out, scenario.llr_values,
                                      label=label, first_frame=first_frame,
                                      allow_errors=allow / total, check_zeros=False)
        check_windows_in_isi_free(report, run.stimulus,
                                  [(d, x) for d, x in pairs if d["seq"] in judged], base, 0,
                                  run.cfo)


async def dc_case(dut, initial, step_value, in_search=False, **options):
    """Removal at the reset shift of one offset per antenna and a step on one."""
    harness = await start(dut)
    report = Report(dut._log)
    num_ant = harness.num_ant
    ant_en = (1 << num_ant) - 1

    # Settling from the specification
    shift = await harness.read("DC_SHIFT")
    report.check(shift == HDL["RV_DC_SHIFT"],
                 f"DC_SHIFT reads {shift} after reset, reset value {HDL['RV_DC_SHIFT']}")
    run = dc_run(num_ant, shift, initial, step_value, in_search, **options)
    cfg = run.cfg
    report.note(f"DC removal k {shift}, N {cfg.n}, s {shift + cfg.n_code}: time constant "
                f"{run.tau:,.0f} groups ({run.tau / cfg.n:.1f} FFT lengths), settled to "
                f"{DC_SETTLED:.0%} after {run.settle:,} groups ({run.settle / cfg.n:.1f} FFT "
                f"lengths, {run.settle / cfg.symbol_len:.1f} symbols of N + L)")
    report.note(f"in search s {dc_search_shift(shift, cfg)}: time constant "
                f"{run.search_tau:,.0f} groups, settled after {run.search_settle:,} groups")
    strobes = run.stimulus.strobes
    peak = max(np.abs(strobes.i).max(), np.abs(strobes.q).max())
    report.check(peak < FULL_SCALE - 1, f"a sample with an offset reaches {peak}, so it clips")
    report.note(f"offsets {[f'{o[0].real:+.0f}{o[0].imag:+.0f}j' for o in run.offsets]} LSB, "
                f"antenna {DC_STEP_ANTENNA} steps by {run.step:.0f} LSB at sample "
                f"{run.step_at:,}, lead-in of {run.stimulus.lead:,} samples of noise")

    # Run
    window = 1 << await harness.read("PWR_LEN")
    settings = await setup(harness, cfg, ant_en)
    poll = cocotb.start_soon(poll_lead_in(harness, run.stimulus.lead, window))
    stats = await play(harness, run.stimulus)
    readings = await poll
    windows, delivered, tail = collect(harness, report)
    report.check(not tail.beats, f"{len(tail.beats)} beats after the last TLAST")
    check_stats(report, stats)
    scenario.compare_chain(report, windows, delivered, settings)
    scenario.check_reports(report, harness.reports(), windows)
    await check_counts(report, harness, windows, delivered)

    check_dc_lead_in(report, run, readings, window)
    check_dc_windows(report, run, windows, delivered, ant_en)
    report.done()


@cocotb.test()
async def dc_offset_per_antenna(dut):
    """Own DC offset per antenna, one stepping mid-run, removed at the reset shift."""
    await dc_case(dut, DC_OFFSETS, DC_STEP_VALUE)


@cocotb.test()
async def dc_step_in_search(dut):
    """A step of 5 % of full scale on one antenna in search, settled before the preamble."""
    await dc_case(dut, (0j,) * 4, DC_STEP_FIVE, in_search=True)


@cocotb.test()
async def dc_step_in_lock(dut):
    """A step of 5 % of full scale on one antenna while locked."""
    await dc_case(dut, (0j,) * 4, DC_STEP_FIVE)


# The window removal gives the time constant 2^s once its weight sum has
# settled, so the step comes three time constants after the end of frame 0.


@cocotb.test()
async def dc_step_in_lock_offset(dut):
    """The step of dc_step_in_lock at a carrier offset of 0.9 subcarrier, K 6."""
    await dc_case(dut, (0j,) * 4, DC_STEP_FIVE, spacings=0.9, k=6,
                  step_after=3 << HDL["RV_DC_SHIFT"])
