# =============================================================================
# test_top_drift.py : schedule, slope seed and combining under offsets
# =============================================================================

import numpy as np

import cocotb

from vzmodel import channel
from vzmodel.tx import Config

import scenario
from scenario import Report
from test_top import add_offsets, check_counts, start, to_lsb
from test_top_sched import move_steps, note_reports, play_checked
from test_top_tracking import (add_noise, combining_case, decisions_by_symbol, sample_cycles,
                               subcarrier_sigma)
from vztop import HDL


def frame_of(desc, base):
    return (desc["frame"] - base) & 0xFFFF


def is_first_region(record):
    return record["flags"] >> HDL["FLAG_LOCK_FIRST"] & 1


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------


def echo_pair(rng, count, delay, below_db):
    """Paths at 0 and delay per antenna, the second below_db down, phases drawn."""
    echo = 10 ** (-below_db / 20)
    out = []
    for _ in range(count):
        phases = np.exp(2j * np.pi * rng.uniform(size=2))
        taps = np.array([1.0, echo]) * phases / np.sqrt(1 + echo ** 2)
        out.append(channel.Multipath(np.array([0, delay]), taps))
    return out


def short_paths(rng, count, span=8):
    """One to four Rayleigh paths of unit total power within span samples."""
    out = []
    for _ in range(count):
        size = int(rng.integers(1, 5))
        delays = np.sort(np.concatenate([[0], rng.choice(np.arange(1, span + 1), size - 1,
                                                         replace=False)]))
        taps = rng.normal(size=size) + 1j * rng.normal(size=size)
        out.append(channel.Multipath(delays.astype(np.int64),
                                     taps / np.sqrt(np.sum(np.abs(taps) ** 2))))
    return out


async def offset_run(dut, configs, paths, label, seed, cfo=0.0, drift=0.0, snr_db=None,
                     dc=None, lead=None, commit=None, lock_frame=0):
    """One run from rst_n on every antenna with noise, DC and clock offsets.

    snr_db holds the SNR per subcarrier of each antenna and dc the offset of
    each antenna as a fraction of full scale. commit holds (config, frames
    after the lock frame) for a commit at a named frame. With lock_frame None
    the transmitted frame of the first demodulated window is found from its
    soft bits, otherwise the lock is taken on that transmitted frame.
    """
    harness = await start(dut)
    report = Report(dut._log)
    num_ant = harness.num_ant
    connected = list(range(num_ant))
    ant_en = (1 << num_ant) - 1
    stimulus = scenario.build(configs, num_ant, connected, paths=paths, cfo=cfo, drift=drift,
                              lead=lead, seed=seed)
    if snr_db is not None:
        end = sum(c.frame_len for c in configs)
        cycles = sample_cycles(stimulus, -stimulus.lead, end)
        for antenna, snr in enumerate(snr_db):
            add_noise(stimulus, *cycles, subcarrier_sigma(configs[0], snr), [antenna],
                      seed + 11 * antenna)
    if dc is not None:
        count = int(np.count_nonzero(stimulus.strobes.valid[:, 0]))
        add_offsets(stimulus, [np.full(count, to_lsb(value)) for value in dc])
    stats, windows, delivered, decoded, base, first_seq = await play_checked(
        harness, report, stimulus, configs[0], ant_en, label, commit)
    report.check(stats["OVF"] == 0 and stats["OB_DROP"] == 0,
                 f"{label}{stats['OVF']} input overflows, {stats['OB_DROP']} output-buffer drops")
    await check_counts(report, harness, windows, delivered)
    if base is not None and lock_frame is None and scenario.demodulated(windows):
        first = scenario.demodulated(windows)[0][0]
        found = scenario.find_first_frame(stimulus, windows, delivered, scenario.llr_values)
        report.note(f"{label}first demodulated window from transmitted frame {found}")
        base = (first["frame"] - found) & 0xFFFF
    elif base is not None:
        base = (base - lock_frame) & 0xFFFF
    return dict(harness=harness, report=report, stimulus=stimulus, windows=windows,
                delivered=delivered, decoded=decoded, stats=stats, base=base,
                first_seq=first_seq, ant_en=ant_en)


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------


def lock_runs(run):
    """Sequence number of each first region, in order."""
    return [r["seq"] for r in run["decoded"] if is_first_region(r)]


def demodulated_frames(run, after_seq=None):
    base, frames = run["base"], len(run["stimulus"].configs)
    return sorted({frame_of(d, base) for d, _ in scenario.demodulated(run["windows"])
                   if frame_of(d, base) < frames
                   and (after_seq is None or ((d["seq"] - after_seq) & 0xFFFF) < 0x8000)})


def note_offsets(run, label, located):
    """Window offsets from the body, frame by frame."""
    base = run["base"]
    rows = {}
    for desc, offset in located:
        rows.setdefault(frame_of(desc, base), []).append(offset)
    run["report"].note(f"{label}window start from the body by frame: "
                       + " ".join(f"{f}:{min(o)}..{max(o)}" for f, o in sorted(rows.items())))


def judged_frames(run, label):
    """Frames after the first demodulated frame of the run, or of the new
    lock where the lock was lost and found again."""
    report, stats = run["report"], run["stats"]
    frames = len(run["stimulus"].configs)
    firsts = lock_runs(run)
    if stats["LOCK_LOST"] == 0:
        report.check(stats["LOCK_ACQ"] == 1 and len(firsts) == 1,
                     f"{label}lock acquired {stats['LOCK_ACQ']} times, "
                     f"{len(firsts)} first regions")
        demod = demodulated_frames(run)
    else:
        report.check(stats["LOCK_ACQ"] > stats["LOCK_LOST"] and len(firsts) >= 2,
                     f"{label}lock lost {stats['LOCK_LOST']} times, acquired "
                     f"{stats['LOCK_ACQ']} times, {len(firsts)} first regions")
        demod = demodulated_frames(run, firsts[-1]) if len(firsts) >= 2 else []
        report.note(f"{label}lock lost {stats['LOCK_LOST']} times, frames demodulated after "
                    f"the last lock {demod}")
    judged = set(range(demod[0] + 1, frames)) if demod else set()
    report.check(bool(judged), f"{label}no frame after the first demodulated frame "
                               f"{demod[:1]} within the run")
    return judged


def check_decisions(report, run, judged, label):
    """Every data symbol of the judged frames delivered whole and decided right."""
    base, stimulus = run["base"], run["stimulus"]
    counts = decisions_by_symbol(stimulus, run["windows"], run["delivered"], base)
    by_frame = {}
    for (frame, _), (wrong, zero, total) in counts.items():
        row = by_frame.setdefault(frame, [0, 0, 0])
        row[0] += wrong
        row[1] += zero
        row[2] += total
    report.note(f"{label}(wrong, zero, soft bits) by frame {dict(sorted(by_frame.items()))}")
    expected = {(f, j) for f in judged for j in range(1, stimulus.configs[f].k + 1)}
    missing = sorted(expected - set(counts))
    report.check(not missing, f"{label}{len(missing)} data symbols of frames {sorted(judged)} "
                              f"not delivered, first (frame, symbol) {missing[:3]}")
    bad = sorted((key, counts[key][0]) for key in expected & set(counts)
                 if counts[key][0] or counts[key][1])
    wrong = sum(counts[key][0] for key in expected & set(counts))
    total = sum(counts[key][2] for key in expected & set(counts))
    report.check(not bad, f"{label}{len(bad)} of {len(expected)} symbols of frames "
                          f"{sorted(judged)} with wrong or zero soft bits, {wrong} of {total} "
                          f"decisions wrong")


def check_labels(report, run, judged, label):
    """Every demodulated window of a transmitted frame labelled once and with
    its frame's configuration, and every symbol of the judged frames windowed."""
    base, configs = run["base"], run["stimulus"].configs
    seen = {}
    for desc, _ in scenario.demodulated(run["windows"]):
        frame = frame_of(desc, base)
        if frame < len(configs):
            seen.setdefault((frame, desc["sym"]), []).append(desc)
    twice = sorted(key for key, labelled in seen.items() if len(labelled) > 1)
    report.check(not twice, f"{label}{len(twice)} symbols windowed more than once, first "
                            f"(frame, symbol) {twice[:3]}")
    mislabelled = []
    for (frame, symbol), labelled in sorted(seen.items()):
        cfg = configs[frame]
        want = (cfg.n_code, cfg.l_code, cfg.b_code, cfg.d_code, cfg.m_code, cfg.k)
        if symbol > cfg.k or any((d["n_code"], d["l_code"], d["b_code"], d["d_code"],
                                  d["m_code"], d["k"]) != want for d in labelled):
            mislabelled.append((frame, symbol))
    report.check(not mislabelled, f"{label}{len(mislabelled)} windows labelled with a symbol "
                                  f"or configuration that their frame does not have, first "
                                  f"(frame, symbol) {mislabelled[:3]}")
    missing = sorted((f, j) for f in judged for j in range(configs[f].k + 1)
                     if (f, j) not in seen)
    report.check(not missing, f"{label}{len(missing)} symbols of frames {sorted(judged)} not "
                              f"windowed, first (frame, symbol) {missing[:3]}")


def check_isi_free(report, run, located, judged, lowest, label):
    """Window starts of the judged frames in [lowest, 0] from the body."""
    base = run["base"]
    chosen = [(frame_of(d, base), d["sym"], o) for d, o in located if frame_of(d, base) in judged]
    outside = [row for row in chosen if not lowest <= row[2] <= 0]
    report.check(bool(chosen) and not outside,
                 f"{label}{len(outside)} of {len(chosen)} windows of frames {sorted(judged)} "
                 f"outside the ISI-free part [{lowest}, 0], first (frame, symbol, offset) "
                 f"{outside[:3]}")


def lock_step(run):
    """Schedule moves from the first region to the preamble of the first
    demodulated frame, and that frame."""
    firsts = [r for r in run["decoded"] if is_first_region(r)]
    demod = demodulated_frames(run)
    if not firsts or not demod:
        return None, None
    preamble = next((r for r in run["decoded"]
                     if frame_of(r, run["base"]) == demod[0] and r["sym"] == 0), None)
    if preamble is None:
        return None, demod[0]
    return move_steps(run["decoded"], firsts[0]["seq"], preamble["seq"]), demod[0]


def seeds_taken(run):
    """Slope and common-phase seed decisions of the estimator, by preamble."""
    base = run["base"]
    desc = {d["seq"]: d for d, _ in run["windows"]}
    rows = []
    for symbol in run["report"].model_symbols:
        if symbol.seeds is None or symbol.seq not in desc:
            continue
        rows.append((frame_of(desc[symbol.seq], base), desc[symbol.seq]["sym"],
                     int(bool(symbol.seeds[0])), int(bool(symbol.seeds[1]))))
    return rows


# -----------------------------------------------------------------------------
# No-ISI schedule, N 2,048, L = B, transmitter from group 0
# -----------------------------------------------------------------------------
# The first preamble starts with the player, inside the acquisition hold of
# the commit, so the lock is taken on a later preamble. The transmitter seeds
# are the realizations of the case.

GROUP0_SEEDS = (1, 2, 3, 4, 5, 6, 7, 8)
GROUP0_FRAMES = 6


@cocotb.test()
async def noisi_lock_step_group0(dut):
    """N 2,048, L 8, B 8, QPSK, K 2 from group 0: lock step in bound, then windows
    and decisions right."""
    cfg = Config(n=2048, l=8, b=8, d=24, bits=2, k=2)
    bound = cfg.n // 32 + 8
    failures = []
    for seed in GROUP0_SEEDS:
        label = f"seed {seed}: "
        paths = scenario.flat_gains(np.random.default_rng(2000 + seed), int(dut.NUM_ANT.value))
        run = await offset_run(dut, [cfg] * GROUP0_FRAMES, paths, label, seed, lead=0,
                               lock_frame=None)
        report = run["report"]
        if run["base"] is not None:
            note_reports(run, label)
            step, first = lock_step(run)
            report.note(f"{label}lock step {step}, first demodulated frame {first}, "
                        f"bound {bound}")
            if run["stats"]["LOCK_LOST"] == 0:
                report.check(step is not None and abs(step) <= bound,
                             f"{label}lock step {step} beyond the acquisition bound {bound}")
            judged = judged_frames(run, label)
            located = scenario.window_offsets(run["stimulus"],
                                              scenario.demodulated(run["windows"]), run["base"])
            note_offsets(run, label, located)
            check_isi_free(report, run, located, judged, -cfg.l, label)
            check_decisions(report, run, judged, label)
        failures += report.failures
    scenario.finish(failures)


# -----------------------------------------------------------------------------
# Echo at 28 against L 32, then N 1,024 at a named frame
# -----------------------------------------------------------------------------
# The ISI-free run is B/2 = 4 samples, where the best subblock ends anywhere
# over the echo's ISI. Eight realizations per build, channel phases and data
# drawn from the seed. The frames after the change leave room for a loss of
# lock, a new search and two frames judged after the new lock.

ECHO_SEEDS = {2: (3101, 3102, 3103, 3104, 3105, 3106, 3107, 3108),
              4: (3201, 3202, 3203, 3204, 3205, 3206, 3207, 3208)}
ECHO_CHANGE = 3
ECHO_FRAMES = 8


@cocotb.test()
async def noisi_schedule_echo(dut):
    """N 512, L 32, B 8, 256-QAM, echo at 28, N 1,024 at frame 3: from the second
    demodulated frame every window ISI-free and every decision right."""
    cfg = Config(n=512, l=32, b=8, d=6, bits=8, k=3)
    new = cfg.with_changes(n=1024)
    configs = [cfg] * ECHO_CHANGE + [new] * (ECHO_FRAMES - ECHO_CHANGE)
    num_ant = int(dut.NUM_ANT.value)
    failures = []
    for seed in ECHO_SEEDS[num_ant]:
        label = f"seed {seed}: "
        paths = echo_pair(np.random.default_rng(seed), num_ant, 28, 6.0)
        run = await offset_run(dut, configs, paths, label, seed, commit=(new, ECHO_CHANGE))
        report = run["report"]
        if run["base"] is not None:
            note_reports(run, label, count=24)
            timing = [(frame_of(r, run["base"]), r["sym"], r["timing"],
                       round(scenario.signed(r["snr"], 16) / 256, 1))
                      for r in run["decoded"] if r["demod"]]
            report.note(f"{label}(frame, symbol, timing, SNR dB) {timing}")
            judged = judged_frames(run, label)
            check_labels(report, run, judged, label)
            located = scenario.window_offsets(run["stimulus"],
                                              scenario.demodulated(run["windows"]), run["base"])
            note_offsets(run, label, located)
            check_isi_free(report, run, located, judged, -(cfg.l - 28), label)
            check_decisions(report, run, judged, label)
        failures += report.failures
    scenario.finish(failures)


# -----------------------------------------------------------------------------
# Echo at 3 against L = B = 8 under 400 ppm
# -----------------------------------------------------------------------------
# No subblock of B samples is ISI-free here, but the last five samples of the
# prefix are, and every window must start in them. Ten K 16 frames give 152
# symbols after lock. Eight realizations per build, four at each sign.

DRIFT_ECHO_DELAY = 3
DRIFT_ECHO_CASES = {2: ((4101, 400e-6), (4102, -400e-6), (4103, 400e-6), (4104, -400e-6),
                        (4105, 400e-6), (4106, -400e-6), (4107, 400e-6), (4108, -400e-6)),
                    4: ((4201, 400e-6), (4202, -400e-6), (4203, 400e-6), (4204, -400e-6),
                        (4205, 400e-6), (4206, -400e-6), (4207, 400e-6), (4208, -400e-6))}
DRIFT_ECHO_FRAMES = 10


@cocotb.test()
async def noisi_schedule_drift(dut):
    """N 256, L 8, B 8, 16-QAM, K 16, echo at 3, 400 ppm either way: every window
    ISI-free and every decision right after the first demodulated frame."""
    cfg = Config(n=256, l=8, b=8, d=12, bits=4, k=16)
    num_ant = int(dut.NUM_ANT.value)
    failures = []
    for seed, drift in DRIFT_ECHO_CASES[num_ant]:
        label = f"seed {seed} {drift * 1e6:+.0f} ppm: "
        paths = echo_pair(np.random.default_rng(seed), num_ant, DRIFT_ECHO_DELAY, 8.0)
        run = await offset_run(dut, [cfg] * DRIFT_ECHO_FRAMES, paths, label, seed, drift=drift)
        report = run["report"]
        if run["base"] is not None:
            judged = judged_frames(run, label)
            check_labels(report, run, judged, label)
            located = scenario.window_offsets(run["stimulus"],
                                              scenario.demodulated(run["windows"]), run["base"])
            note_offsets(run, label, located)
            check_isi_free(report, run, located, judged, -(cfg.l - DRIFT_ECHO_DELAY), label)
            check_decisions(report, run, judged, label)
        failures += report.failures
    scenario.finish(failures)


# -----------------------------------------------------------------------------
# Slope seed at 20 to 29 dB with carrier, clock and DC offsets
# -----------------------------------------------------------------------------


# Each case holds (config, SNR per subcarrier, drift, carrier offset in
# subcarriers, DC, path span, frames, seeds). The K 2 case runs more frames to
# judge about as many symbols as the others.

SEED_CASES = {
    4: ((Config(n=512, l=64, b=16, d=24, bits=4, k=5), 20.0, -282e-6, -0.112, 0.027, 8, 5,
         (5101, 5102, 5103)),),
    2: ((Config(n=512, l=80, b=16, d=24, bits=4, k=4), 29.0, 205e-6, -0.289, 0.024, 8, 5,
         (5101, 5102, 5103)),
        (Config(n=512, l=80, b=16, d=6, bits=4, k=2), 20.0, 206e-6, -0.011, 0.018, 16, 8,
         (5201, 5202, 5203))),
}


def slope_seed_state(rows, first):
    """Slope seed decision at the first seeding preamble from the first
    demodulated frame on."""
    taken = [row for row in rows if first is not None and row[0] >= first and row[1] == 0]
    if not taken:
        return "no slope seed decision"
    frame, _, slope, _ = taken[0]
    return f"slope seed {'taken' if slope else 'dropped'} at frame {frame}"


@cocotb.test()
async def slope_seed_offsets(dut):
    """16-QAM at N 512 with clock, carrier and DC offsets, four antennas at 20 dB,
    or two at 29 dB (D 24) and at 20 dB (D 6): no wrong decision after the first
    demodulated frame, the slope seed decision reported."""
    num_ant = int(dut.NUM_ANT.value)
    failures = []
    for cfg, snr, drift, spacings, dc, span, frames, seeds in SEED_CASES[num_ant]:
        for seed in seeds:
            rng = np.random.default_rng(seed)
            paths = short_paths(rng, num_ant, span)
            offsets = [dc * np.exp(2j * np.pi * rng.uniform()) for _ in range(num_ant)]
            label = f"seed {seed} {drift * 1e6:+.0f} ppm {spacings:+} subcarrier: "
            run = await offset_run(dut, [cfg] * frames, paths, label, seed,
                                   cfo=spacings / cfg.n, drift=drift, snr_db=[snr] * num_ant,
                                   dc=offsets)
            report = run["report"]
            report.note(f"{label}path delays per antenna {[p.delays.tolist() for p in paths]}")
            if run["base"] is not None:

                # The seed decision is not on the ports. It is taken from the
                # unit models on the captured windows, whose soft bits the
                # chain comparison holds bit-exact.
                rows = seeds_taken(run)
                demod = demodulated_frames(run)
                state = slope_seed_state(rows, demod[0] if demod else None)
                report.note(f"{label}seeds (frame, symbol, slope taken, phase taken) {rows}, "
                            f"{state}")

                judged = judged_frames(run, label)
                check_decisions(report, run, judged, f"{label[:-2]}, {state}: ")
            failures += report.failures
    scenario.finish(failures)


# -----------------------------------------------------------------------------
# Combining with a noisy antenna under a carrier offset
# -----------------------------------------------------------------------------
# At 0.2 subcarrier the fine CFO loop must carry the NCO from the coarse value,
# so a loop that follows the noisy antenna can be told from one that does not
# run.

COMBINING_CFO_SEEDS = (1201, 1202, 1203, 1204, 1205, 1206)


@cocotb.test()
async def combining_cfo_noisy_antenna(dut):
    """24 dB and 4 dB antennas, 0.2 subcarrier: combined SNR at least the strong antenna's."""
    failures = []
    for seed in COMBINING_CFO_SEEDS:
        failures += await combining_case(dut, seed, 0.2, f"seed {seed} +0.2 subcarrier: ")
    scenario.finish(failures)
