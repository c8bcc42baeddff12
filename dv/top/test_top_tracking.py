# =============================================================================
# test_top_tracking.py : tracking loops, window offset and combining
# =============================================================================

import numpy as np

import cocotb

from vzmodel import channel, rx_float, tx
from vzmodel.tx import Config

import scenario
from scenario import Report
from test_top import check_stats, collect, echo_paths, play, setup, start
from test_top_sched import jump_run, lock_base, note_reports
from vztop import HDL


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------


def unit_gains(rng, count):
    """Flat channels of unit power and random phase, one per antenna."""
    return [channel.Multipath(np.zeros(1, dtype=np.int64),
                              np.array([np.exp(2j * np.pi * rng.uniform())]))
            for _ in range(count)]


def subcarrier_sigma(cfg, snr_db):
    """Noise per I or Q component in LSB for an SNR per used subcarrier.

    The signal power lies in the 2·Ku used bins and white noise spreads over
    all N, so the SNR per subcarrier is the sample SNR times N/(2·Ku).
    """
    power = 2 * tx.INPUT_RMS ** 2 * cfg.n / (2 * cfg.ku)
    return np.sqrt(power / 10 ** (snr_db / 10) / 2)


def sample_cycles(stimulus, first, last):
    """Strobe cycles of transmitted samples first to last (exclusive)."""
    frames = stimulus.strobes.frames
    return 4 * int(frames[stimulus.lead + first]), 4 * int(frames[stimulus.lead + last])


def add_noise(stimulus, first, last, sigma, antennas, seed, replace=False):
    """Gaussian noise on the strobed samples of the given cycles and antennas.

    With replace set the noise takes the place of the signal.
    """
    rng = np.random.default_rng(seed)
    strobes = stimulus.strobes
    limit = (1 << 15) - 1
    for antenna in antennas:
        rows = np.flatnonzero(strobes.valid[first:last, antenna]) + first
        for part in (strobes.i, strobes.q):
            noise = np.rint(sigma * rng.normal(size=rows.size)).astype(np.int64)
            base = 0 if replace else part[rows, antenna]
            part[rows, antenna] = np.clip(base + noise, -limit - 1, limit)


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------


def decisions_by_symbol(stimulus, windows, delivered, base):
    """Wrong and zero soft bits of every delivered data symbol.

    Returns {(frame, symbol): (wrong, zero, soft bits)}.
    """
    tx_by_key = {(s.frame, s.index): s for s in stimulus.symbols}
    data = {d["seq"]: d for d, _ in scenario.demodulated(windows) if d["sym"]}
    counts = {}
    for out in delivered:
        desc = data.get(out.seq)
        if desc is None or any(u["abort"] for u in out.users):
            continue
        key = ((desc["frame"] - base) & 0xFFFF, desc["sym"])
        sym = tx_by_key.get(key)
        if sym is None:
            continue
        llr = np.array([scenario.llr_values(b.data, sym.cfg.bits) for b in out.beats]).reshape(-1)
        if llr.size != sym.bits.size:
            counts[key] = (sym.bits.size, 0, sym.bits.size)
            continue
        wrong = np.count_nonzero(((llr < 0) & (sym.bits == 0)) | ((llr > 0) & (sym.bits == 1)))
        counts[key] = (int(wrong), int(np.count_nonzero(llr == 0)), int(llr.size))
    return counts


def check_clean(report, counts, judged, label=""):
    """Every data symbol of judged decided right, none missing."""
    missing = [key for key in judged if key not in counts]
    report.check(not missing, f"{label}{len(missing)} judged symbols not delivered, "
                              f"first (frame, symbol) {missing[:3]}")
    bad = [(key, counts[key][0], counts[key][1]) for key in sorted(judged) if key in counts
           and (counts[key][0] or counts[key][1])]
    wrong = sum(counts[key][0] for key in judged if key in counts)
    total = sum(counts[key][2] for key in judged if key in counts)
    report.note(f"{label}{wrong} of {total} judged decisions wrong; "
                f"(frame, symbol), wrong, zero: {bad[:12]}")
    report.check(total > 0 and not bad,
                 f"{label}{len(bad)} of {len(judged)} clean symbols with wrong or zero soft "
                 f"bits, {wrong} of {total} decisions wrong")


def frame_windows(windows, base, frames):
    return [(d, x) for d, x in windows if ((d["frame"] - base) & 0xFFFF) in frames]


def constellation_snr(stimulus, windows, delivered, base):
    """SNR in dB of the symbol-mode values y/G against the sent points."""
    tx_by_key = {(s.frame, s.index): s for s in stimulus.symbols}
    data = {d["seq"]: d for d, _ in scenario.demodulated(windows) if d["sym"]}
    signal = error = 0.0
    wrong = total = 0
    for out in delivered:
        desc = data.get(out.seq)
        if desc is None or any(u["abort"] for u in out.users):
            continue
        sym = tx_by_key.get(((desc["frame"] - base) & 0xFFFF, desc["sym"]))
        if sym is None:
            continue
        z = np.array([scenario.symbol_mode_value(b.data) for b in out.beats])
        if z.size != sym.points.size:
            continue
        signal += float(np.sum(np.abs(sym.points) ** 2))
        error += float(np.sum(np.abs(z - sym.points) ** 2))
        wrong += int(np.count_nonzero(rx_float.slice_points(z, sym.cfg.bits) != sym.points))
        total += z.size
    snr = round(10 * np.log10(signal / error), 2) if error else None
    return snr, wrong, total


# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------


async def noisy_run(dut, configs, paths, connected, ant_en, noise, label, mode=0, seed=1,
                    cfo=0.0):
    """One run from rst_n with noise added to or replacing the signal.

    noise holds (first sample, last sample, sigma, antennas, replace) in
    transmitted samples, a first sample of None being the start of the lead-in.
    """
    harness = await start(dut)
    report = Report(dut._log)
    stimulus = scenario.build(configs, harness.num_ant, connected, paths=paths, cfo=cfo,
                              seed=seed)
    for number, (first, last, sigma, antennas, replace) in enumerate(noise):
        cycles = sample_cycles(stimulus, -stimulus.lead if first is None else first, last)
        add_noise(stimulus, *cycles, sigma, antennas, seed + 7 * number, replace)
    settings = await setup(harness, configs[0], ant_en, mode=mode)
    stats = await play(harness, stimulus)
    windows, delivered, tail = collect(harness, report)
    report.check(not tail.beats, f"{label}{len(tail.beats)} beats after the last TLAST")
    report.note(f"{label}statistics at the end of the frames: {stats}")
    scenario.compare_chain(report, windows, delivered, settings, label)
    decoded = scenario.check_reports(report, harness.reports(), windows, label)
    base, first_seq = lock_base(report, decoded, label)
    return dict(harness=harness, report=report, stimulus=stimulus, windows=windows,
                delivered=delivered, decoded=decoded, stats=stats, base=base,
                first_seq=first_seq, ant_en=ant_en)


def note_snr(run, frames, label=""):
    base = run["base"]
    snrs = [(((r["frame"] - base) & 0xFFFF), r["sym"], round(signed_snr(r["snr"]) / 256, 1))
            for r in run["decoded"]
            if r["demod"] and r["sym"] and ((r["frame"] - base) & 0xFFFF) in frames]
    run["report"].note(f"{label}reported SNR in dB (frame, symbol, SNR): {snrs}")


def signed_snr(value):
    return value - (1 << 16) if value & 0x8000 else value


# -----------------------------------------------------------------------------
# Rates after noise in lock
# -----------------------------------------------------------------------------

OUTAGE_NOISE = 300 / np.sqrt(2)


@cocotb.test()
async def outage_noise_rates(dut):
    """Noise in place of the signal over LOL_COUNT - 1 preambles, twice: clean frames right."""
    cfg = Config(n=256, l=32, b=8, d=12, bits=4, k=2)
    lol = HDL["RV_LOL_COUNT"]
    num_ant = int(dut.NUM_ANT.value)
    # Frames 0 to 2 clean, then noise from the first data symbol of frame 3
    # over the next lol - 1 preambles, back from a preamble for two clean
    # frames, and the same again.
    outage = lol - 1
    first_out = 3
    back = first_out + outage + 1
    second_out = back + 2
    frames = second_out + outage + 3
    configs = [cfg] * frames
    noise = []
    for start_frame in (first_out, second_out):
        first = start_frame * cfg.frame_len + cfg.symbol_len
        last = (start_frame + outage + 1) * cfg.frame_len
        noise.append((first, last, OUTAGE_NOISE, range(num_ant), True))
    rng = np.random.default_rng(401)
    run = await noisy_run(dut, configs, scenario.flat_gains(rng, num_ant),
                          list(range(num_ant)), (1 << num_ant) - 1, noise, "", seed=401)
    report, stats, base = run["report"], run["stats"], run["base"]
    check_stats(report, stats)
    report.check(stats["PRE_MISS"] == 2 * outage,
                 f"{stats['PRE_MISS']} preambles missed, expected {2 * outage}")
    if base is None:
        report.done()
    note_reports(run, "", count=3 * frames)
    clean = [f for f in range(1, frames)
             if not first_out <= f <= first_out + outage
             and not second_out <= f <= second_out + outage]
    judged = {(f, j) for f in clean for j in range(1, cfg.k + 1)}
    counts = decisions_by_symbol(run["stimulus"], run["windows"], run["delivered"], base)
    note_snr(run, set(clean))
    check_clean(report, counts, judged)
    report.done()


NOISY_FRAME = 2
NOISY_SYMBOLS = (3, 4)


async def noisy_symbols_run(dut):
    """K 6 frames with 9,000 LSB rms per component added to two data symbols of frame 2."""
    cfg = Config(n=256, l=32, b=8, d=12, bits=4, k=6)
    num_ant = int(dut.NUM_ANT.value)
    configs = [cfg] * 5
    first = NOISY_FRAME * cfg.frame_len + NOISY_SYMBOLS[0] * cfg.symbol_len
    last = NOISY_FRAME * cfg.frame_len + (NOISY_SYMBOLS[-1] + 1) * cfg.symbol_len
    rng = np.random.default_rng(402)
    run = await noisy_run(dut, configs, scenario.flat_gains(rng, num_ant),
                          list(range(num_ant)), (1 << num_ant) - 1,
                          [(first, last, 9000.0, range(num_ant), False)], "", seed=402)
    check_stats(run["report"], run["stats"])
    if run["base"] is not None:
        note_snr(run, set(range(1, len(configs))))
        run["counts"] = decisions_by_symbol(run["stimulus"], run["windows"], run["delivered"],
                                            run["base"])
    return run, cfg, len(configs)


@cocotb.test()
async def noisy_data_symbols_rates(dut):
    """Noise on two data symbols: every decision before them and from the next preamble right."""
    run, cfg, frames = await noisy_symbols_run(dut)
    report = run["report"]
    if run["base"] is None:
        report.done()
    before = {(f, j) for f in range(1, NOISY_FRAME + 1) for j in range(1, cfg.k + 1)
              if f < NOISY_FRAME or j < NOISY_SYMBOLS[0]}
    later = {(f, j) for f in range(NOISY_FRAME + 1, frames) for j in range(1, cfg.k + 1)}
    check_clean(report, run["counts"], before, "before the noise: ")
    check_clean(report, run["counts"], later, "from the next preamble on: ")
    report.done()


@cocotb.test()
async def noisy_data_symbols_same_frame(dut):
    """Noise on two data symbols: the clean symbols after them in their frame decided right."""
    run, cfg, _ = await noisy_symbols_run(dut)
    report = run["report"]
    if run["base"] is None:
        report.done()
    rest = {(NOISY_FRAME, j) for j in range(NOISY_SYMBOLS[-1] + 1, cfg.k + 1)}
    check_clean(report, run["counts"], rest, "rest of the noisy frame: ")
    report.done()


# -----------------------------------------------------------------------------
# Change to the largest N under a sampling-clock offset
# -----------------------------------------------------------------------------


@cocotb.test()
async def new_n_sampling_offset(dut):
    """98 ppm, N 256 to N 2,048 at a named frame: no wrong decision after its first frame."""
    # N 2,048 at 98 ppm is a quarter sample per symbol, the limit case of the
    # small build, and costs half the samples of N 4,096 at 49 ppm on the
    # large build, so both builds run it.
    cfg = Config(n=256, l=64, b=16, d=12, bits=2, k=2)
    new = Config(n=2048, l=512, b=32, d=12, bits=2, k=2)
    drift = 98e-6
    configs = [cfg] * 2 + [new] * 2
    num_ant = int(dut.NUM_ANT.value)
    paths = scenario.flat_gains(np.random.default_rng(501), num_ant)
    run = await jump_run(dut, configs, paths, [(0, 0, 0, 0)], "", commit=(new, 2),
                         drift=drift)
    report, stats, base = run["report"], run["stats"], run["base"]
    check_stats(report, stats)
    report.check(stats["CFG_LATE"] == 0 and stats["PRE_MISS"] == 0,
                 f"{stats['CFG_LATE']} late commits, {stats['PRE_MISS']} missed preambles")
    if base is None:
        report.done()
    counts = decisions_by_symbol(run["stimulus"], run["windows"], run["delivered"], base)
    for frame in range(1, len(configs)):
        rows = [counts[key] for key in counts if key[0] == frame]
        report.note(f"frame {frame} (N {configs[frame].n}): "
                    f"{sum(r[0] for r in rows)} of {sum(r[2] for r in rows)} decisions wrong")
    judged = {(f, j) for f in range(3, len(configs)) for j in range(1, new.k + 1)}
    check_clean(report, counts, judged, "after the first frame at N 2,048: ")
    report.done()


# -----------------------------------------------------------------------------
# L and B change in the no-ISI state
# -----------------------------------------------------------------------------


@cocotb.test()
async def noisi_prefix_change(dut):
    """No ISI-free region, L 32 B 32 to L 16 B 16: window at L - backoff, decisions right."""
    cfg = Config(n=256, l=32, b=32, d=12, bits=2, k=3)
    new = cfg.with_changes(l=16, b=16, bits=8)
    configs = [cfg] * 2 + [new] * 2
    num_ant = int(dut.NUM_ANT.value)
    paths = scenario.flat_gains(np.random.default_rng(601), num_ant)
    run = await jump_run(dut, configs, paths, [(0, 0, 0, 0)], "", commit=(new, 2))
    report, stats, base = run["report"], run["stats"], run["base"]
    check_stats(report, stats)
    report.check(stats["CFG_LATE"] == 0 and stats["PRE_MISS"] == 0,
                 f"{stats['CFG_LATE']} late commits, {stats['PRE_MISS']} missed preambles")
    if base is None:
        report.done()
    note_reports(run, "", count=4 * len(configs))
    backoff = HDL["RV_WIN_BACKOFF"]
    target = new.l - backoff
    noisi = 1 << HDL["FLAG_NOISI"]
    reports = [r for r in run["decoded"]
               if r["demod"] and ((r["frame"] - base) & 0xFFFF) in (2, 3)]
    report.check(len(reports) == 2 * (new.k + 1),
                 f"{len(reports)} demodulated reports of the new frames")
    placed = [r for r in reports if r["flags"] & noisi]
    report.note(f"{len(placed)} of {len(reports)} reports of the new frames without an "
                "ISI-free region")
    off = [(r["seq"], r["timing"], r["spread"]) for r in placed if r["timing"] != target]
    report.check(not off, f"{len(off)} of {len(placed)} windows of the new frames without an "
                          f"ISI-free region not at L - backoff = {target}, first (seq, timing, "
                          f"spread) {off[:3]}")
    new_windows = frame_windows(scenario.demodulated(run["windows"]), base, {2, 3})
    located = scenario.window_offsets(run["stimulus"], new_windows, base)
    offsets = sorted({o for _, o in located})
    report.note(f"window start from the body in the new frames: {offsets}")
    report.check(bool(located) and all(-new.l <= o < 0 for _, o in located),
                 f"windows of the new frames at {offsets} from the body, not inside the "
                 f"prefix of {new.l}")
    counts = decisions_by_symbol(run["stimulus"], run["windows"], run["delivered"], base)
    judged = {(f, j) for f in (2, 3) for j in range(1, new.k + 1)}
    check_clean(report, counts, judged, "new frames: ")
    report.done()


# -----------------------------------------------------------------------------
# Echo inside the prefix without an ISI-free subblock
# -----------------------------------------------------------------------------

ECHO_DELAY = 28


@cocotb.test()
async def noisi_echo_new_n(dut):
    """Echo at 28 against L 32, B 8, N 256 to 512: windows after the first demodulated
    frame ISI-free."""
    # The ISI-free run of 4 samples is shorter than B, so every subblock over
    # the echo's ISI scores about the same and the best one need not end at
    # the prefix end.
    cfg = Config(n=256, l=32, b=8, d=6, bits=8, k=12)
    new = cfg.with_changes(n=512)
    change = 3
    configs = [cfg] * change + [new] * 3
    num_ant = int(dut.NUM_ANT.value)
    paths = echo_paths(np.random.default_rng(733), num_ant, 0, ECHO_DELAY)
    run = await jump_run(dut, configs, paths, [(0, 0, 0, 0)], "", commit=(new, change))
    report, stats, base = run["report"], run["stats"], run["base"]
    check_stats(report, stats)
    report.check(stats["CFG_LATE"] == 0 and stats["PRE_MISS"] == 0,
                 f"{stats['CFG_LATE']} late commits, {stats['PRE_MISS']} missed preambles")
    if base is None:
        report.done()
    after = set(range(change, len(configs)))
    noisi = 1 << HDL["FLAG_NOISI"]

    timing = {r["seq"]: r["timing"] for r in run["decoded"]}
    for frame in range(1, len(configs)):
        reports = [r for r in run["decoded"]
                   if r["demod"] and ((r["frame"] - base) & 0xFFFF) == frame]
        report.note(f"frame {frame} (N {configs[frame].n}) timing: "
                    + " ".join(f"{r['sym']}:{r['timing']}{'n' if r['flags'] & noisi else ''}"
                               for r in reports))

    # windows of the new frames
    new_windows = frame_windows(scenario.demodulated(run["windows"]), base, after)
    report.check(len(new_windows) == len(after) * (new.k + 1),
                 f"{len(new_windows)} windows in frames {sorted(after)}, expected "
                 f"{len(after) * (new.k + 1)}")
    placed = [d for d, _ in new_windows if d["flags"] & noisi]
    report.check(len(placed) == len(new_windows),
                 f"{len(new_windows) - len(placed)} of {len(new_windows)} windows after the "
                 "change placed with an ISI-free region, so the case is not reached")
    located = scenario.window_offsets(run["stimulus"], new_windows, base)
    lowest = -(new.l - ECHO_DELAY)
    bad = [((d["frame"] - base) & 0xFFFF, d["sym"], o) for d, o in located
           if not lowest <= o <= 0]
    early = sorted({o + new.l - timing[d["seq"]] for d, o in located if d["seq"] in timing})
    report.note(f"window start from the body after the change: "
                f"{[o for _, o in located]}, schedule from the true prefix {early}")
    report.check(bool(located) and not bad,
                 f"{len(bad)} windows of frames {sorted(after)} outside the ISI-free part "
                 f"[{lowest}, 0] of the prefix, first (frame, symbol, offset) {bad[:3]}")

    # windows of the old frames after the first demodulated one
    demodulated = scenario.demodulated(run["windows"])
    shown = sorted({(d["frame"] - base) & 0xFFFF for d, _ in demodulated})
    before = set(range(shown[0] + 1, change)) if shown else set()
    old_windows = frame_windows(demodulated, base, before)
    report.check(len(old_windows) == len(before) * (cfg.k + 1),
                 f"{len(old_windows)} windows in frames {sorted(before)}, expected "
                 f"{len(before) * (cfg.k + 1)}")
    located = scenario.window_offsets(run["stimulus"], old_windows, base)
    lowest = -(cfg.l - ECHO_DELAY)
    bad = [((d["frame"] - base) & 0xFFFF, d["sym"], o) for d, o in located
           if not lowest <= o <= 0]
    report.check(not bad, f"{len(bad)} windows of frames {sorted(before)} outside the "
                          f"ISI-free part [{lowest}, 0] of the prefix, first (frame, symbol, "
                          f"offset) {bad[:3]}")

    # decisions
    counts = decisions_by_symbol(run["stimulus"], run["windows"], run["delivered"], base)
    for frame in range(1, len(configs)):
        rows = [counts[key] for key in counts if key[0] == frame]
        report.note(f"frame {frame} (N {configs[frame].n}): "
                    f"{sum(r[0] for r in rows)} of {sum(r[2] for r in rows)} decisions wrong")
    if before:
        check_clean(report, counts, {(f, j) for f in before for j in range(1, cfg.k + 1)},
                    "before the change: ")
    judged = {(f, j) for f in after for j in range(1, new.k + 1)}
    check_clean(report, counts, judged, "after the change to N 512: ")
    report.done()


# -----------------------------------------------------------------------------
# Combining with a noisy antenna
# -----------------------------------------------------------------------------


def nco_error(run, spacings, cfg, frames):
    """RMS of the reported NCO increment against the carrier offset, in subcarriers."""
    base = run["base"]
    errors = [r["cfo"] / 2.0 ** 32 * cfg.n - spacings for r in run["decoded"]
              if r["demod"] and ((r["frame"] - base) & 0xFFFF) in frames]
    return round(float(np.sqrt(np.mean(np.square(errors)))), 4) if errors else None


def first_demodulated_frame(run, frames):
    """First transmitted frame of the run with a demodulated window."""
    base = run["base"]
    found = sorted({(d["frame"] - base) & 0xFFFF for d, _ in scenario.demodulated(run["windows"])}
                   & set(range(frames)))
    return found[0] if found else None


def measured_symbols(stimulus, windows, delivered, base):
    """(frame, symbol) of the delivered data symbols that constellation_snr takes."""
    tx_by_key = {(s.frame, s.index): s for s in stimulus.symbols}
    data = {d["seq"]: d for d, _ in scenario.demodulated(windows) if d["sym"]}
    keys = []
    for out in delivered:
        desc = data.get(out.seq)
        if desc is None or any(u["abort"] for u in out.users):
            continue
        key = ((desc["frame"] - base) & 0xFFFF, desc["sym"])
        if key in tx_by_key and len(out.beats) == tx_by_key[key].points.size:
            keys.append(key)
    return keys


# Two spans of two frames are judged: the frames after the first demodulated
# one, and the first demodulated frame with the next.

COMBINING_FRAMES = 4
COMBINING_SPANS = (("from the first demodulated frame", 0),
                   ("after the first demodulated frame", 1))


def span_measure(run, cfg, spacings, frames, label):
    """Combined SNR and NCO error of each span, or None where not measured."""
    report = run["report"]
    first = first_demodulated_frame(run, frames)
    report.check(first is not None and first + 2 < frames,
                 f"{label}first demodulated frame {first} leaves no two frames after it")
    out = {}
    for name, skip in COMBINING_SPANS:
        if first is None:
            out[name] = (None, None, [])
            continue
        judged = set(range(first + skip, first + skip + 2)) & set(range(frames))
        chosen = frame_windows(run["windows"], run["base"], judged)
        keys = set(measured_symbols(run["stimulus"], chosen, run["delivered"], run["base"]))
        expected = {(f, j) for f in judged for j in range(1, cfg.k + 1)}
        report.check(bool(expected) and keys == expected,
                     f"{label}{name}: {len(keys & expected)} of {len(expected)} data symbols "
                     f"of frames {sorted(judged)} measured, missing {sorted(expected - keys)[:3]}")
        snr, wrong, total = constellation_snr(run["stimulus"], chosen, run["delivered"],
                                              run["base"])
        error = nco_error(run, spacings, cfg, judged)
        report.note(f"{label}{name}, frames {sorted(judged)}: combined SNR {snr} dB, {wrong} of "
                    f"{total} points sliced wrong, NCO error {error} subcarrier rms")
        report.check(total > 0 and snr is not None and error is not None,
                     f"{label}{name}: no symbol-mode value judged, none off its point, or no "
                     f"NCO increment reported")
        out[name] = (snr, error, sorted(judged))
    return out


async def combining_case(dut, seed, spacings, label):
    """Failures of one realization: the strong antenna alone, then both."""
    cfg = Config(n=256, l=32, b=8, d=12, bits=6, k=6)
    frames = COMBINING_FRAMES
    strong, weak = 0, 1
    paths = unit_gains(np.random.default_rng(seed), 2)
    configs = [cfg] * frames
    end = frames * cfg.frame_len
    noise = [(None, end, subcarrier_sigma(cfg, 24.0), [strong], False),
             (None, end, subcarrier_sigma(cfg, 4.0), [weak], False)]
    results = {}
    failures = []
    for name, ant_en in (("strong antenna", 1 << strong), ("both", (1 << strong) | (1 << weak))):
        run_label = f"{label}{name}: "
        run = await noisy_run(dut, configs, paths, [strong, weak], ant_en, noise, run_label,
                              mode=1, seed=seed, cfo=spacings / cfg.n)
        report = run["report"]
        check_stats(report, run["stats"])
        if run["base"] is not None:
            results[name] = span_measure(run, cfg, spacings, frames, run_label)
        failures += report.failures

    # combined against the strong antenna alone
    for span, _ in COMBINING_SPANS:
        rows = [results[name][span] for name in ("strong antenna", "both") if name in results]
        if len(rows) < 2 or any(None in row[:2] for row in rows) or rows[0][2] != rows[1][2]:
            failures.append(f"{label}{span}: SNR or NCO error not measured in both runs: {rows}")
            continue
        (alone, alone_error, judged), (both, both_error, _) = rows
        text = (f"combined SNR {both:.2f} dB against {alone:.2f} dB with the strong antenna "
                f"alone, NCO error {both_error:.4f} against {alone_error:.4f} subcarrier rms")
        dut._log.info(f"{label}{span}, frames {judged}: {text}")
        if both < alone:
            failures.append(f"{label}{span}, frames {judged}: combined SNR {both:.2f} dB below "
                            f"the strong antenna alone at {alone:.2f} dB, NCO error "
                            f"{both_error:.4f} against {alone_error:.4f} subcarrier rms")
    return failures


# Each seed draws the channel phases, data and noise of one realization.

COMBINING_SEEDS = (1101, 1102, 1103, 1104, 1105, 1106, 1107)


@cocotb.test()
async def combining_noisy_antenna(dut):
    """24 dB and 4 dB antennas, seven realizations: combined SNR at least the strong
    antenna's, from and after the first demodulated frame."""
    failures = []
    for seed in COMBINING_SEEDS:
        failures += await combining_case(dut, seed, 0.0, f"seed {seed}: ")
    scenario.finish(failures)
