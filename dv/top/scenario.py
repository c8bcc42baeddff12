# =============================================================================
# scenario.py : top-level stimulus and result checks
# =============================================================================

import os
from dataclasses import dataclass, field

import numpy as np

from vzmodel import channel, demap, rx, rx_float, tx
from vzmodel.tx import Config, Transmitter

from vztop import HDL, field_of, signed, split_symbols, write_player

LONG = os.environ.get("VZ_TOP_LONG", "0") not in ("", "0")

# Test channel of the correlator section: 15 paths at round(k*127/14)
# samples, variances proportional to exp(-d/12).
SBC_MAX_DELAY = 128
SBC_TRMS = 12.0


def test_paths(rng, count, max_delay=SBC_MAX_DELAY, trms=SBC_TRMS):
    return [channel.exponential_pdp(rng, max_delay, trms, spacing="uniform")
            for _ in range(count)]


def flat_gains(rng, count):
    """One path per antenna with a random complex gain of magnitude 0.5 to 1.2."""
    out = []
    for _ in range(count):
        gain = rng.uniform(0.5, 1.2) * np.exp(2j * np.pi * rng.uniform())
        out.append(channel.Multipath(np.zeros(1, dtype=np.int64), np.array([gain])))
    return out


@dataclass
class Stimulus:
    """Transmitted frames, received rows and the player words."""

    configs: list
    symbols: list
    rows: np.ndarray
    lead: int
    strobes: object
    paths: list = field(default_factory=list)
    drift: float = 0.0
    connected: list = field(default_factory=lambda: [0])

    def frame_symbols(self, frame):
        return [s for s in self.symbols if s.frame == frame]


def build(configs, num_ant, connected, paths=None, snr=None, cfo=0.0, drift=0.0,
          lead=None, tail=None, skew=None, gap_prob=0.0, seed=1, switches=()):
    """Frames through the channel and the front-end strobes.

    connected lists the antennas that receive a signal; the others get no
    strobe. The lead-in before the first preamble is noise at the link's
    level (or silence on a noiseless link). switches holds (sample, paths)
    pairs: from that transmitted sample on, the link has the new paths.
    """
    samples, symbols = Transmitter(seed).frames(configs)
    lead = 2 * configs[0].n + 600 if lead is None else lead
    # The schedule runs on into the silence after the last frame, so the tail
    # lasts until loss of power ends the lock (two power windows of 2^10
    # groups at the reset value of PWR_LEN) and the pipeline drains.
    tail = configs[-1].symbol_len + 2 * 1024 + 400 if tail is None else tail
    if paths is None:
        paths = [channel.flat() for _ in connected]
    padded = channel.pad(samples, lead, tail)
    rows = channel.Link(paths, snr_db=snr, cfo=cfo, drift=drift, seed=seed).apply(padded)
    for sample, new_paths in switches:
        # the same seed gives the same noise, so only the channel changes
        later = channel.Link(new_paths, snr_db=snr, cfo=cfo, drift=drift,
                             seed=seed).apply(padded)
        first = int((lead + sample) / (1 + drift))
        rows[:, first:] = later[:, first:]
    # the tail is silent, noise included, so that loss of power ends the lock
    quiet = int((lead + samples.size) / (1 + drift)) + 160
    rows[:, quiet:] = 0
    full = np.zeros((num_ant, rows.shape[1]), dtype=complex)
    for row, antenna in enumerate(connected):
        full[antenna] = rows[row]
    if skew is None:
        skew = [a % 4 for a in range(num_ant)]
    strobes = channel.strobe(full[: max(connected) + 1], num_ant, skew=skew,
                             gap_prob=gap_prob, seed=seed)
    mask = np.zeros(num_ant, dtype=bool)
    mask[list(connected)] = True
    strobes.valid[:, ~mask] = False
    return Stimulus(configs, symbols, full[list(connected)], lead, strobes, paths, drift,
                    list(connected))


def player_files(stimulus, directory="."):
    return write_player(stimulus.strobes, directory)


def overdrive(stimulus, symbols, gain):
    """Front-end overload: the samples of the given symbols scaled by gain and
    clipped to 16 bits, on every antenna."""
    assert stimulus.drift == 0.0, "overdrive needs the transmitted sample grid"
    frames = stimulus.strobes.frames
    for sym in symbols:
        first = 4 * int(frames[stimulus.lead + sym.start])
        last = 4 * int(frames[stimulus.lead + sym.end])
        for part in (stimulus.strobes.i, stimulus.strobes.q):
            part[first:last] = np.clip(part[first:last] * gain, -(1 << 15), (1 << 15) - 1)


def clipped_samples(stimulus):
    """Strobed samples per antenna whose I or Q is at either end of the range."""
    strobes = stimulus.strobes
    edge = ((strobes.i == (1 << 15) - 1) | (strobes.i == -(1 << 15))
            | (strobes.q == (1 << 15) - 1) | (strobes.q == -(1 << 15)))
    return [int(np.count_nonzero(edge[:, a] & strobes.valid[:, a]))
            for a in range(strobes.valid.shape[1])]


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------


class Report:
    """Collects failures so that one run reports every broken check."""

    def __init__(self, log):
        self.log = log
        self.failures = []
        self.model_symbols = []

    def check(self, condition, message):
        if not condition:
            self.failures.append(message)
            self.log.error(message)
        return condition

    def note(self, message):
        self.log.info(message)

    def done(self):
        finish(self.failures)


def finish(failures):
    """Fails the test with every failed check on a line of its own.

    dv/bin/check_results.py waives a listed shortfall line by line, so a check
    that fails beside it is never hidden behind it.
    """
    if failures:
        raise AssertionError("\n".join(" ".join(f.split("\n")) for f in failures))


def llr_values(data, bits):
    return demap.unpack_llr(data, bits)


def symbol_mode_value(data):
    y_i = (data >> demap.YI_LSB) & ((1 << demap.Y_W) - 1)
    y_q = (data >> demap.YQ_LSB) & ((1 << demap.Y_W) - 1)
    g = (data >> demap.G_LSB) & ((1 << demap.G_W) - 1)
    y_i -= (y_i >> (demap.Y_W - 1)) << demap.Y_W
    y_q -= (y_q >> (demap.Y_W - 1)) << demap.Y_W
    return (y_i + 1j * y_q) / max(g, 1)


def compare_chain(report, windows, delivered, settings, label="", complete=True,
                  flushed_after=()):
    """Every delivered soft-bit beat against the unit models on the windows.

    Returns the expected data symbols keyed by seq. Delivered symbols must be
    the expected data symbols in order, each exactly once, except where the
    drop flag marks a gap. A gap after a seq in flushed_after needs no drop
    flag, because a withdrawn soft reset discards the symbols held after its
    close-out without counting them.
    """
    chain = rx.Chain(settings)
    every = chain.run(windows)
    expected = [e for e in every if e.is_data]
    by_seq = {e.seq: e for e in expected}
    order = [e.seq for e in expected]
    report.note(f"{label}{len(windows)} windows, {len(expected)} data symbols in, "
                f"{len(delivered)} symbols out")
    position = 0
    mismatches = 0
    unknown = []
    previous = None
    for out in delivered:
        users = out.users
        seq = users[0]["seq"]
        report.check(all(u["seq"] == seq for u in users),
                     f"{label}symbol {seq}: beats carry different seqs")
        if seq not in by_seq:
            unknown.append(seq)
            continue
        index = order.index(seq)
        skipped = index - position
        report.check(skipped >= 0, f"{label}seq {seq} out of order or duplicated")
        if skipped > 0 and previous not in flushed_after:
            report.check(users[0]["drop"] == 1,
                         f"{label}{skipped} symbols before seq {seq} lost without a drop flag")
        previous = seq
        position = index + 1
        exp = by_seq[seq]
        aborted = any(u["abort"] for u in users)
        mode = settings.symbol_mode
        report.check([u["first"] for u in users] == [1] + [0] * (len(users) - 1),
                     f"{label}seq {seq}: first flag not on the first beat alone")
        report.check(all(u["symbol_mode"] == mode and (b.data >> 63) == mode
                         for u, b in zip(users, out.beats) if not u["abort"]),
                     f"{label}seq {seq}: symbol-mode flag or TDATA bit 63 wrong")
        report.check(all((b.user >> 45) == 0 for b in out.beats),
                     f"{label}seq {seq}: TUSER bits 47:45 not zero")
        report.check(len({u["drop"] for u in users}) == 1,
                     f"{label}seq {seq}: drop flag differs between beats")
        if aborted:
            close = out.beats[-1]
            report.check(users[-1]["abort"] == 1 and close.last == 1 and close.data == 0
                         and users[-1]["csi"] == 0 and sum(u["abort"] for u in users) == 1,
                         f"{label}seq {seq}: close-out beat malformed")
        if not mode:
            bits = 2 * (exp.desc["m_code"] + 1)
            report.check(all((b.data >> (6 * bits)) == 0 for b in out.beats),
                         f"{label}seq {seq}: TDATA bits above the soft bits not zero")
        count_ok = len(out.beats) == len(exp.beats) or (aborted and len(out.beats) <= len(exp.beats) + 1)
        report.check(count_ok, f"{label}seq {seq}: {len(out.beats)} beats, expected {len(exp.beats)}")
        report.check(all(u["tag"] == exp.desc["tag"] for u in users),
                     f"{label}seq {seq}: TUSER tag differs from the window descriptor")
        for beat, user, want in zip(out.beats, users, exp.beats):
            if user["abort"] and beat.last:
                break
            if (beat.data != want.data or user["subcarrier"] != want.subcarrier
                    or user["csi"] != want.csi):
                mismatches += 1
                if mismatches <= 5:
                    report.note(f"{label}seq {seq} k={want.subcarrier}: got data {beat.data:016x} "
                                f"k {user['subcarrier']} csi {user['csi']}, expected "
                                f"{want.data:016x} csi {want.csi}")
    report.check(mismatches == 0, f"{label}{mismatches} soft-bit beats differ from the model")
    report.check(not unknown, f"{label}{len(unknown)} symbols delivered but never windowed, "
                              f"first seq {unknown[:1]}")
    if complete:
        report.check(position == len(order),
                     f"{label}{len(order) - position} windowed data symbols never delivered")
    report.model_symbols = every
    return expected


def is_train(desc):
    return (desc["flags"] >> HDL["FLAG_TRAIN"]) & 1


def demodulated(windows):
    """Windows without the tracking-only symbols of a lock frame."""
    return [(d, x) for d, x in windows if not is_train(d)]


def frame_offset(windows):
    """DUT frame number of transmitted frame 1 (the first demodulated frame)."""
    return windows[0][0]["frame"] if windows else None


def find_first_frame(stimulus, windows, delivered, bits_of):
    """Transmitted frame of the first window, from the first delivered symbol."""
    windows = demodulated(windows)
    if not windows or not delivered:
        return 1
    first = windows[0][0]
    target = delivered[0]
    desc = next((d for d, _ in windows if d["seq"] == target.seq), None)
    if desc is None:
        return 1
    best, best_errors = 1, None
    for frame in range(len(stimulus.configs)):
        frame_of_first = frame - ((desc["frame"] - first["frame"]) & 0xFFFF)
        sym = next((s for s in stimulus.symbols
                    if s.frame == frame and s.index == desc["sym"]), None)
        if sym is None or frame_of_first < 0:
            continue
        llr = np.array([bits_of(b.data, sym.cfg.bits) for b in target.beats]).reshape(-1)
        if llr.size != sym.bits.size:
            continue
        errors = np.count_nonzero((llr < 0) != (sym.bits == 1))
        if best_errors is None or errors < best_errors:
            best, best_errors = frame_of_first, errors
    return best


def check_against_tx(report, stimulus, windows, delivered, bits_of, label="",
                     first_frame=1, allow_errors=0.0, check_zeros=None):
    """Hard decisions and window labels against the transmitted frames.

    A wrong sign counts as an error. A zero soft bit carries no decision; it
    fails the test where check_zeros is set (by default when no error is
    allowed). Tracking-only windows carry no decision and are left out.
    """
    windows = demodulated(windows)
    if not report.check(bool(windows), f"{label}no window reached the FFT"):
        return
    if first_frame is None:
        first_frame = find_first_frame(stimulus, windows, delivered, bits_of)
        report.note(f"{label}first windowed frame is transmitted frame {first_frame}")
    first = windows[0][0]
    report.check(first["sym"] == 0, f"{label}the first window is not a preamble")
    base = first["frame"] - first_frame
    tx_by_key = {(s.frame, s.index): s for s in stimulus.symbols}
    seq_key = {}
    frame_count = len(stimulus.configs)
    for desc, _ in windows:
        frame = (desc["frame"] - base) & 0xFFFF
        if frame_count <= frame < frame_count + 4:
            # windows placed in the silence after the last frame
            continue
        sym = tx_by_key.get((frame, desc["sym"]))
        if not report.check(sym is not None,
                            f"{label}window seq {desc['seq']} names frame {frame} symbol {desc['sym']}"):
            continue
        cfg = sym.cfg
        report.check((desc["n_code"], desc["l_code"], desc["b_code"], desc["d_code"],
                      desc["m_code"], desc["k"])
                     == (cfg.n_code, cfg.l_code, cfg.b_code, cfg.d_code, cfg.m_code, cfg.k),
                     f"{label}seq {desc['seq']} descriptor configuration differs from frame {frame}")
        seq_key[desc["seq"]] = sym
    frames = sorted({(d["frame"] - base) & 0xFFFF for d, _ in windows} - set(
        range(frame_count, frame_count + 4)))
    for frame in frames:
        want = [(s.frame, s.index) for s in stimulus.frame_symbols(frame)]
        got = [((d["frame"] - base) & 0xFFFF, d["sym"]) for d, _ in windows
               if (d["frame"] - base) & 0xFFFF == frame]
        if frame != frames[-1]:
            report.check(got == want, f"{label}frame {frame} windows {len(got)} of {len(want)}")
    errors = zeros = total = 0
    for out in delivered:
        sym = seq_key.get(out.seq)
        if sym is None or any(u["abort"] for u in out.users):
            continue
        bits = sym.cfg.bits
        llr = np.array([bits_of(b.data, bits) for b in out.beats]).reshape(-1)
        if llr.size != sym.bits.size:
            report.check(False, f"{label}seq {out.seq}: {llr.size} soft bits for {sym.bits.size}")
            continue
        wrong = np.flatnonzero(((llr < 0) & (sym.bits == 0)) | ((llr > 0) & (sym.bits == 1)))
        if wrong.size:
            carriers = tx.data_subcarriers(sym.cfg, sym.index)[wrong // bits]
            report.note(f"{label}seq {out.seq}, frame {sym.frame} symbol {sym.index}: "
                        f"{wrong.size} wrong signs on subcarriers {sorted(set(carriers.tolist()))}")
        errors += wrong.size
        zeros += np.count_nonzero(llr == 0)
        total += llr.size
    report.note(f"{label}{total} soft bits, {errors} wrong signs, {zeros} zero")
    report.check(total > 0, f"{label}no soft bit to compare with the transmitted bits")
    report.check(errors <= allow_errors * total,
                 f"{label}{errors} of {total} hard decisions differ from the transmitted bits")
    if check_zeros is None:
        check_zeros = allow_errors == 0.0
    if check_zeros:
        report.check(zeros == 0, f"{label}{zeros} of {total} soft bits are zero")
    return base


def turned_back(samples, cfo):
    """Window without its mean, turned back by the carrier offset cfo (cycles
    per sample) that the NCO removed, so that it matches the input."""
    window = samples - samples.mean()
    return window * np.exp(2j * np.pi * cfo * np.arange(window.size))


def window_offsets(stimulus, windows, base, cfo=0.0):
    """Window start minus body start of every demodulated window.

    Tracking-only windows are placed before the lock step and are left out.
    The search spans L + N/4 on either side of the body start, so a window
    placed from a wrong schedule is found where it lies and not at the
    largest sidelobe near the prefix. The window is turned back by the
    carrier offset cfo.
    """
    row = stimulus.rows[0]
    antenna = stimulus.connected[0]
    tx_by_key = {(s.frame, s.index): s for s in stimulus.symbols}
    offsets = []
    for desc, samples in demodulated(windows):
        sym = tx_by_key.get(((desc["frame"] - base) & 0xFFFF, desc["sym"]))
        if sym is None:
            continue
        n, l = sym.cfg.n, sym.cfg.l
        body = int(round((stimulus.lead + sym.body_start) / (1 + stimulus.drift)))
        span = l + n // 4
        start = max(0, body - span)
        segment = row[start: min(len(row), body + n + span)]
        window = turned_back(samples[antenna], cfo)
        corr = np.abs(np.correlate(segment, window, mode="valid"))
        offsets.append((desc, start + int(np.argmax(corr)) - body))
    return offsets


# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------


def decode_report(beats):
    b0, b1, b2 = (b.data for b in beats)
    move_w = HDL["DESC_MOVE_W"]
    return dict(
        seq=field_of(b0, 0, 16), frame=field_of(b0, 16, 16), sym=field_of(b0, 32, 8),
        tag=field_of(b0, 40, 4), flags=field_of(b0, 44, 8), snr_present=field_of(b0, 52, 1),
        demod=field_of(b0, 53, 1), timing=signed(field_of(b1, 0, 16), 16),
        spread=signed(field_of(b1, 16, 16), 16), snr=field_of(b1, 32, 16),
        move=signed(field_of(b1, 48, move_w), move_w), cfo=signed(field_of(b2, 0, 32), 32),
        n_code=field_of(b2, 32, 3), l_code=field_of(b2, 35, 8), b_code=field_of(b2, 43, 2),
        d_code=field_of(b2, 45, 2), m_code=field_of(b2, 47, 3),
        reserved=(field_of(b0, 54, 10) | field_of(b1, 48 + move_w, 16 - move_w)
                  | field_of(b2, 50, 14)))


def check_spreads(report, decoded, windows=(), label=""):
    """Every report's delay spread against the rule of window control.

    d = min(L, max(0, isi - min(e, 0))) lies in [0, L] of the report's own L
    code. A report whose estimate never arrived (FLAG_ABORT) carries 0, and
    one whose own estimate found no ISI-free region carries L. FLAG_NOISI of a
    window placed in the no-ISI state is already in its descriptor, so only a
    flag that the descriptor lacks is the estimate's. The ISI end and the
    prefix-end error are not reported, so the rule between them is checked
    against known channels only.
    """
    noisi = 1 << HDL["FLAG_NOISI"]
    abort = 1 << HDL["FLAG_ABORT"]
    placed = {d["seq"]: d["flags"] & noisi for d, _ in windows}
    bad = [(r["seq"], r["spread"], 8 * r["l_code"]) for r in decoded
           if not 0 <= r["spread"] <= 8 * r["l_code"]]
    report.check(not bad, f"{label}{len(bad)} of {len(decoded)} reports carry a delay spread "
                          f"outside [0, L], first (seq, spread, L) {bad[:3]}")
    aborted = [(r["seq"], r["spread"]) for r in decoded if r["flags"] & abort and r["spread"]]
    report.check(not aborted, f"{label}{len(aborted)} reports without an estimate carry a "
                              f"delay spread, first (seq, spread) {aborted[:3]}")
    own = [r for r in decoded
           if r["flags"] & noisi and not r["flags"] & abort and placed.get(r["seq"]) == 0]
    short = [(r["seq"], r["spread"], 8 * r["l_code"]) for r in own
             if r["spread"] != 8 * r["l_code"]]
    report.check(not short, f"{label}{len(short)} of {len(own)} reports without an ISI-free "
                            f"region carry a spread other than L, first (seq, spread, L) "
                            f"{short[:3]}")
    return not (bad or aborted or short)


def check_reports(report, beats, windows, label="", complete=True):
    """Report packets against the window descriptors and the model's SNR."""
    packets, tail = split_symbols(beats)
    report.check(not tail.beats or not complete, f"{label}{len(tail.beats)} report beats open")
    decoded = []
    for packet in packets:
        aborted = any(b.user & 1 for b in packet.beats)
        if aborted:
            report.check(packet.beats[-1].user & 1 and packet.beats[-1].data == 0
                         and len(packet.beats) <= 3, f"{label}report close-out malformed")
            continue
        if not report.check(len(packet.beats) == 3, f"{label}report of {len(packet.beats)} beats"):
            continue
        decoded.append(decode_report(packet.beats))
    report.check(all(r["reserved"] == 0 for r in decoded), f"{label}report reserved bits set")
    seqs = [r["seq"] for r in decoded]
    report.check(all(((b - a) & 0xFFFF) not in (0,) and ((b - a) & 0x8000) == 0
                     for a, b in zip(seqs, seqs[1:])), f"{label}reports out of seq order")
    by_seq = {r["seq"]: r for r in decoded}
    model = {m.seq: m for m in report.model_symbols}
    missing = wrong = snr_wrong = 0
    for desc, _ in windows:
        r = by_seq.get(desc["seq"])
        if r is None:
            missing += 1
            continue
        # a tracking-only window is reported as not demodulated, without SNR
        train = is_train(desc)
        same = (r["demod"] == 1 - train and r["frame"] == desc["frame"] and r["sym"] == desc["sym"]
                and r["tag"] == desc["tag"] and r["move"] == desc["move"]
                and (r["n_code"], r["l_code"], r["b_code"], r["d_code"], r["m_code"])
                == (desc["n_code"], desc["l_code"], desc["b_code"], desc["d_code"],
                    desc["m_code"]))
        expect = None if train else model.get(desc["seq"])
        if train:
            loose = (1 << HDL["FLAG_NOISI"]) | (1 << HDL["FLAG_ABORT"])
            same = (same and r["snr_present"] == 0
                    and (r["flags"] | loose) == ((desc["flags"] & ~(1 << HDL["FLAG_FFT_SAT"])) | loose))
        if expect is not None:
            # FLAG_NOISI of a report comes from the symbol's own estimate and
            # FLAG_ABORT also marks an estimate that never arrived, which only
            # the correlator knows; FLAG_FFT_SAT comes from the FFT.
            sat = 1 << HDL["FLAG_FFT_SAT"]
            loose = (1 << HDL["FLAG_NOISI"]) | (1 << HDL["FLAG_ABORT"])
            flags = (desc["flags"] & ~sat) | (sat if expect.sat else 0)
            same = (same and (r["flags"] | loose) == (flags | loose)
                    and (r["flags"] & flags & loose) == (flags & loose))
            # the estimator reports every symbol, 0x8000 when it has no estimate
            snr_ok = r["snr_present"] == 1 and r["snr"] == int(expect.snr) & 0xFFFF
            if not snr_ok:
                snr_wrong += 1
                if snr_wrong <= 3:
                    report.note(f"{label}seq {desc['seq']}: SNR {r['snr_present']}/{r['snr']}, "
                                f"model {expect.snr}")
        if not same:
            wrong += 1
            if wrong <= 3:
                report.note(f"{label}seq {desc['seq']}: report {r}, descriptor {desc}")
    report.check(missing == 0 or not complete, f"{label}{missing} windowed symbols without a report")
    report.check(wrong == 0, f"{label}{wrong} reports differ from their window descriptors")
    report.check(snr_wrong == 0, f"{label}{snr_wrong} report SNRs differ from the model")
    check_spreads(report, decoded, windows, label)
    windowed = {d["seq"] for d, _ in windows}
    report.check(all(r["snr_present"] == 0 and r["snr"] == 0 for r in decoded
                     if r["seq"] not in windowed),
                 f"{label}a symbol that was not windowed reports an SNR")
    if decoded:
        spreads = [r["spread"] for r in decoded if r["demod"]]
        if spreads:
            report.note(f"{label}{len(decoded)} reports, delay spread min {min(spreads)} "
                        f"median {int(np.median(spreads))} max {max(spreads)}")
    return decoded
