# =============================================================================
# dc_window_study.py : DC removal measured over the FFT windows in lock
# =============================================================================
"""Figures of the DC removal that, in lock at k >= 12, takes no per-sample
step and corrects the estimate once per FFT window from the window's sum.

A residual DC r gives the window sum B = r·exp(j·psi_c)·N·h(eps) after
derotation, psi_c the NCO angle at the window centre and
h(eps) = sin(pi·eps) / (N·sin(pi·eps/N)). A preamble is summed on its two
halves, each orthogonal to the even subcarriers, which gains h(eps/2). A
measured window m gives U = mu·(d + r - A'), d the rounded estimate over the
window and A' the integrator once the update before it is in. The gain is
mu = v / Wt with v = h² and Wt = lambda·Wt + v, lambda = (1 - 2^-s)^E and E
the groups between measured windows. The first update of a lock takes
mu = 1 and is applied before the next window when it is formed in time, and
every other update at the prefix start of the symbol after the next window.

1. Limits chosen on calibration seeds: the offset above which data windows
   are measured only before the first preamble of a lock, and the clip count
   above which an antenna's window gives no update.
2. Target seeds, noiseless: largest error and wrong 1024-QAM decisions on
   subcarriers -2 to +2 per demodulated frame, and on subcarriers -2 and +2
   of the demodulated preambles, against the present gear-up.
3. Noise of 5 dB: power that the estimate adds next to DC, per frame.
4. Residual CFO of the NCO from 0.003 to 0.05 subcarrier.
5. Front end overdriven to 6 dB over the rms: clipped windows and errors.
6. A DC step in lock: time constant and 1 % settling against 2^s.
7. Loop gain of the fixed-point update against 1/(K·h) over the offset.
8. Long frames, offsets past one subcarrier after a change of N.

Model only, no simulator. Flat channel with a random phase per antenna, two
antennas, k = 14, L = N/8, windows 8 samples before the prefix end, DC 4 % of
full scale with its own phase per antenna.
"""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "cordic"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "..", "rtl", "input"))
import cordic_model  # noqa: E402
import gen_dcwin_tables as tables  # noqa: E402
from vzmodel import tx  # noqa: E402

CAL_SEEDS = tuple(range(81000, 81004))
TARGET_SEEDS = tuple(range(82000, 82008))
ANTENNAS = 2
FULL_SCALE = 1 << 15
DC_LEVEL = 0.04 * FULL_SCALE
DC_STEP = 2463.0
SHIFT = 14
SEARCH_GEAR = 6
DC_FRAC = 19
RESIDUAL_CFO = 0.003
BINS = (-2, -1, 1, 2)
PREAMBLE_BINS = (-2, 2)
MASK32 = (1 << 32) - 1
HALF = 1 << (DC_FRAC - 1)

# Fixed point of the update, as built
UPDATE_FRAC = 15
A_LIMIT = 1 << 35
X_LIMIT = 1 << 33
MU_ONE = 1 << 16
EARLY_GROUPS = 4 * 4 + 12      # large build, the longer of the two
ROT_GAIN = cordic_model.gain(tables.ROT_STAGES)

# 1024-QAM: half the level spacing, and the largest error allowed after the
# first demodulated frame, 6 dB under it
HALF_SPACING = tx.pam_scale(10)
ERROR_LIMIT_DB = 20 * np.log10(HALF_SPACING) - 6.0

LIMIT_CANDIDATES = (0.5, 0.625, 0.75, 1.0, 4.0)
CLIP_CANDIDATES = (16, 8, 4)        # limit N/c
CLIP_SKIP_ALLOWED = 0.01
CAL_RESIDUAL = 0.02                 # acquisition CFO error bound at 15 dB, rounded up


def db(value):
    return 10.0 * np.log10(np.maximum(value, 1e-30))


# -----------------------------------------------------------------------------
# Streams
# -----------------------------------------------------------------------------
class Stream:
    """Frames of one configuration after a lead-in of 2N + 64 groups, with a
    carrier offset, DC and optional noise. Rows are seeds times antennas,
    and the antennas of a seed see the same symbols with their own channel
    phase, DC and noise."""

    def __init__(self, cfg, frames, eps, seeds, snr_db=None, step_at=None,
                 residual=RESIDUAL_CFO, antennas=ANTENNAS, backoff_db=None):
        n = cfg.n
        self.cfg, self.eps, self.seeds = cfg, eps, seeds
        self.lead = 2 * n + 64
        self.lock = self.lead + 11 * n // 8 + cfg.l
        rows, dc = [], []
        for seed in seeds:
            samples, symbols = tx.Transmitter(seed).frames([cfg] * frames)
            rng = np.random.default_rng(seed + 7)
            for _ in range(antennas):
                turn = np.exp(2j * np.pi * rng.random())
                rows.append(np.concatenate([np.zeros(self.lead, complex), samples * turn]))
                dc.append(DC_LEVEL * np.exp(2j * np.pi * rng.random()))
        self.symbols = symbols
        signal = np.array(rows)
        self.runs = signal.shape[0]
        length = signal.shape[1]
        t = np.arange(length)
        self.scale = tx.time_scale(n)
        if backoff_db is not None:
            # full scale this far above the rms of one component
            gain = FULL_SCALE / (tx.INPUT_RMS * 10 ** (backoff_db / 20))
            signal = signal * gain
            self.scale = self.scale * gain
        signal = signal * np.exp(2j * np.pi * eps * t / n)
        if snr_db is not None:
            rng = np.random.default_rng(seeds[0] + 11)
            sigma = self.scale / np.sqrt(n * 10 ** (snr_db / 10))
            signal = signal + sigma / np.sqrt(2) * (rng.standard_normal(signal.shape)
                                                    + 1j * rng.standard_normal(signal.shape))
        self.dc = np.repeat(np.array(dc)[:, None], length, axis=1)
        if step_at is not None:
            turn = np.exp(2j * np.pi * np.random.default_rng(seeds[0] + 13).random())
            self.dc[:, step_at:] += DC_STEP * turn
        self.x_i, self.x_q = tx.quantize(signal + self.dc)
        self.x = self.x_i + 1j * self.x_q
        self.clip = ((self.x_i == 32767) | (self.x_i == -32768)
                     | (self.x_q == 32767) | (self.x_q == -32768))
        self._phases(seeds, antennas)

        # NCO from lock, with the residual CFO of the coarse estimate
        self.inc = int(round((eps + residual) * 2 ** 32 / n))
        phase = (-self.inc * (t - self.lock)) % (1 << 32)
        self.phase = np.where(t >= self.lock, phase, 0)
        self.turn = np.exp(2j * np.pi * self.phase / 2 ** 32)

        # windows 8 samples before the prefix end, stepped from the symbol
        # issued two after the first region (data symbol 1 of frame 0)
        self.prefix = [s.start + self.lead for s in symbols]
        self.windows = [p + max(0, cfg.l - 8) for p in self.prefix]
        self.first_stepped = 3
        self.first_demod = 2 if cfg.k == 1 else 1

    def _phases(self, seeds, antennas):
        """Channel phase of every row, for the reference of bin_errors."""
        phases = []
        for seed in seeds:
            rng = np.random.default_rng(seed + 7)
            for _ in range(antennas):
                phases.append(np.exp(2j * np.pi * rng.random()))
                rng.random()
        self.channel = np.array(phases)

    def centre_angle(self, group):
        """NCO angle half a group before the given one, 16 bits."""
        psi = (int(self.phase[group]) + (self.inc >> 1)) & MASK32
        return psi >> 16


# -----------------------------------------------------------------------------
# Present removal
# -----------------------------------------------------------------------------
def search_fixed(stream):
    """Integrator after the per-sample steps of the search gear, floor read,
    no step from a clipped sample."""
    s = SEARCH_GEAR + stream.cfg.n_code
    acc_i = np.zeros(stream.runs, np.int64)
    acc_q = np.zeros(stream.runs, np.int64)
    for t in range(stream.lock):
        keep = ~stream.clip[:, t]
        y_i = stream.x_i[:, t] - (acc_i >> DC_FRAC)
        y_q = stream.x_q[:, t] - (acc_q >> DC_FRAC)
        acc_i += np.where(keep, y_i << (DC_FRAC - s), 0)
        acc_q += np.where(keep, y_q << (DC_FRAC - s), 0)
    return acc_i, acc_q


def gear_schedule(stream):
    n_code = stream.cfg.n_code
    gears = np.full(stream.x.shape[1], SEARCH_GEAR, np.int64)
    t = stream.lock
    for gear in range(SEARCH_GEAR, SHIFT):
        gears[t:t + (1 << (gear + n_code))] = gear
        t += 1 << (gear + n_code)
    gears[t:] = SHIFT
    return gears


def gear_up_float(stream):
    """Estimate per sample of the per-sample gear-up."""
    gains = 2.0 ** -(gear_schedule(stream) + stream.cfg.n_code)
    est = np.zeros(stream.runs, complex)
    out = np.empty_like(stream.x)
    for t in range(stream.x.shape[1]):
        out[:, t] = est
        est += (stream.x[:, t] - est) * gains[t]
    return out


# -----------------------------------------------------------------------------
# Window removal
# -----------------------------------------------------------------------------
def dirichlet(eps, n):
    if abs(eps) < 1e-12:
        return 1.0
    return np.sin(np.pi * eps) / (n * np.sin(np.pi * eps / n))


def window_sums_fixed(stream, start, length, d_i, d_q):
    """Sums of the TD bus samples of groups start to start + length - 1, with
    the CORDIC, gain and saturation of the stage."""
    span = slice(start, start + length)
    y_i = np.clip(stream.x_i[:, span] - d_i[:, None], -32768, 32767)
    y_q = np.clip(stream.x_q[:, span] - d_q[:, None], -32768, 32767)
    angle = (stream.phase[span] >> 16).astype(np.int64)
    angle = np.where(angle >= 32768, angle - 65536, angle)
    angle = np.broadcast_to(angle, y_i.shape)
    ox, oy, _ = cordic_model.cordic(y_i.ravel(), y_q.ravel(), angle.ravel(),
                                    np.ones(y_i.size, bool), 18, 16, 16)
    ti = np.clip((ox * 79594 + (1 << 16)) >> 17, -32768, 32767).reshape(y_i.shape)
    tq = np.clip((oy * 79594 + (1 << 16)) >> 17, -32768, 32767).reshape(y_i.shape)
    return ti.sum(axis=1), tq.sum(axis=1)


def rotate_fixed(sum_i, sum_q, n_code, psi):
    """Sum shifted by n and turned by -psi through the 14-iteration rotator."""
    angle = -psi & 0xFFFF
    angle = angle - 65536 if angle >= 32768 else angle
    runs = len(sum_i)
    out_x, out_y, _ = cordic_model.cordic(sum_i >> n_code, sum_q >> n_code,
                                          np.full(runs, angle), np.ones(runs, bool),
                                          tables.ROT_W, 16, tables.ROT_STAGES)
    return out_x, out_y


class Design:
    """Rules of the window removal; data_limit in subcarriers, clip_div the
    clip limit N/clip_div, early the groups after the window end from which
    the first update of a lock can be applied."""

    def __init__(self, data_limit=0.625, clip_div=8, early=EARLY_GROUPS, weighted=True):
        self.data_limit = data_limit
        self.clip_div = clip_div
        self.early = early
        self.weighted = weighted


def window_loop(stream, design, fixed, acc=None, shift=SHIFT):
    """Estimate in force over every window, one complex value per row."""
    cfg = stream.cfg
    n, n_code = cfg.n, cfg.n_code
    runs = stream.runs
    if acc is None:
        acc = search_fixed(stream)
    acc_i, acc_q = acc[0].copy(), acc[1].copy()
    est = (acc_i + 1j * acc_q) / 2.0 ** DC_FRAC
    abs_inc = abs(stream.inc)
    eps_nco = stream.inc * n / 2 ** 32
    data_e10 = abs_inc >> (14 - n_code)
    limit_e10 = int(round(design.data_limit * 1024))
    first_pending = True            # data windows above the limit until the first preamble
    weight = 0                      # Wt, Q13.22 (fixed) or float
    last_point = None
    pending = []                    # (window index before which it is in, update)
    in_force = [None] * len(stream.windows)
    last_late = None

    def rounded():
        return (((acc_i + HALF) >> DC_FRAC) + 1j * ((acc_q + HALF) >> DC_FRAC))

    for index, start in enumerate(stream.windows):
        # updates due before this window
        for entry in [p for p in pending if p[0] == index]:
            if fixed:
                acc_i[:] = np.clip(acc_i + (entry[1].real.astype(np.int64) << (DC_FRAC - UPDATE_FRAC)),
                                   -A_LIMIT, A_LIMIT - 1)
                acc_q[:] = np.clip(acc_q + (entry[1].imag.astype(np.int64) << (DC_FRAC - UPDATE_FRAC)),
                                   -A_LIMIT, A_LIMIT - 1)
            else:
                est = est + entry[1]
            pending.remove(entry)
        in_force[index] = rounded() if fixed else est.copy()
        if index < stream.first_stepped:
            continue

        preamble = stream.symbols[index].index == 0
        measured = preamble or data_e10 < limit_e10 or first_pending
        e10 = abs_inc >> (15 - n_code) if preamble else data_e10
        gain = tables.loop_gain(e10) if measured else None
        if gain is None:
            continue
        point = start + (n // 4 if preamble else n // 2)

        # gain mu from the weights
        if fixed:
            v = tables.weight(abs(gain)) if design.weighted else 1 << 22
            if weight == 0:
                weight, mu = v, MU_ONE
            else:
                s = shift + n_code
                for _ in range(point - last_point):
                    weight -= weight >> s
                weight += v
                mu = tables.gain_mu(v, weight)
        else:
            h = dirichlet(eps_nco / 2, n // 2) if preamble else dirichlet(eps_nco, n)
            v = h * h if design.weighted else 1.0
            if weight == 0:
                weight, mu = v, 1.0
            else:
                weight = weight * (1 - 2.0 ** -(shift + n_code)) ** (point - last_point) + v
                mu = v / weight
        last_point = point
        if preamble:
            first_pending = False

        # residual over the window
        if fixed:
            d_i, d_q = (acc_i + HALF) >> DC_FRAC, (acc_q + HALF) >> DC_FRAC
            if preamble:
                r_i = np.zeros(runs, np.int64)
                r_q = np.zeros(runs, np.int64)
                for offset in (0, n // 2):
                    s_i, s_q = window_sums_fixed(stream, start + offset, n // 2, d_i, d_q)
                    psi = stream.centre_angle(start + offset + n // 4)
                    o_i, o_q = rotate_fixed(s_i, s_q, n_code, psi)
                    r_i, r_q = r_i + o_i, r_q + o_q
            else:
                s_i, s_q = window_sums_fixed(stream, start, n, d_i, d_q)
                r_i, r_q = rotate_fixed(s_i, s_q, n_code, stream.centre_angle(start + n // 2))
            # the update before is in A' whether or not it has been applied
            ahead_i, ahead_q = acc_i.copy(), acc_q.copy()
            for _, update in pending:
                ahead_i += update.real.astype(np.int64) << (DC_FRAC - UPDATE_FRAC)
                ahead_q += update.imag.astype(np.int64) << (DC_FRAC - UPDATE_FRAC)
            ahead_i = np.clip(ahead_i, -A_LIMIT, A_LIMIT - 1)
            ahead_q = np.clip(ahead_q, -A_LIMIT, A_LIMIT - 1)
            big_i = np.clip((r_i * gain) >> 5, -X_LIMIT, X_LIMIT - 1)
            big_q = np.clip((r_q * gain) >> 5, -X_LIMIT, X_LIMIT - 1)
            diff_i = np.clip(big_i - ((ahead_i - (d_i << DC_FRAC)) >> 4), -X_LIMIT, X_LIMIT - 1)
            diff_q = np.clip(big_q - ((ahead_q - (d_q << DC_FRAC)) >> 4), -X_LIMIT, X_LIMIT - 1)
            update = ((diff_i * mu) >> 16) + 1j * ((diff_q * mu) >> 16)
        else:
            turn = stream.turn[start:start + n]
            part = (stream.x[:, start:start + n] - est[:, None]) * turn
            if preamble:
                residual = 0
                for offset in (0, n // 2):
                    psi = 2 * np.pi * ((int(stream.phase[start + offset + n // 4])
                                        + stream.inc / 2) / 2 ** 32)
                    total = part[:, offset:offset + n // 2].sum(axis=1)
                    residual = residual + total * np.exp(-1j * psi)
                residual = residual / (n * dirichlet(eps_nco / 2, n // 2))
            else:
                psi = 2 * np.pi * ((int(stream.phase[start + n // 2]) + stream.inc / 2) / 2 ** 32)
                residual = part.sum(axis=1) * np.exp(-1j * psi) / (n * dirichlet(eps_nco, n))
            ahead = est + sum(u for _, u in pending)
            update = (est + residual - ahead) * mu

        # an antenna whose window clipped too often gives no update
        clipped = stream.clip[:, start:start + n].sum(axis=1) > n // design.clip_div
        update = np.where(clipped, 0, update)

        # An update goes in before the next window when it is formed in time
        # and the update of the window before is not still waiting, and
        # otherwise after the next window.
        early = False
        waiting = last_late == index - 1
        if not waiting and index + 1 < len(stream.windows):
            point_early = max(stream.prefix[index + 1], start + n + design.early)
            early = point_early < stream.windows[index + 1]
        last_late = None if early else index
        pending.append((index + (1 if early else 2), update))
    return in_force


# -----------------------------------------------------------------------------
# Errors next to DC
# -----------------------------------------------------------------------------
def bin_errors(stream, estimate, bins=BINS):
    """Error of every window on the bins, relative to the channel there.
    Returns (windows, rows, bins) complex."""
    n = stream.cfg.n
    out = np.zeros((len(stream.windows), stream.runs, len(bins)), complex)
    t_all = np.arange(n)
    for index, start in enumerate(stream.windows):
        span = slice(start, start + n)
        turn = stream.turn[span]
        if isinstance(estimate, list):
            left = (stream.dc[:, span] - estimate[index][:, None]) * turn
        else:
            left = (stream.dc[:, span] - estimate[:, span]) * turn
        spectrum = np.fft.fft(left, axis=1)
        body = stream.prefix[index] + stream.cfg.l
        t = np.arange(start, start + n)
        for b, k in enumerate(bins):
            tone = (stream.scale / n * np.exp(2j * np.pi * k * (t - body) / n)
                    * np.exp(2j * np.pi * stream.eps * t / n) * turn)
            channel = np.sum(tone * np.exp(-2j * np.pi * k * t_all / n))
            out[index, :, b] = spectrum[:, k % n] / (channel * stream.channel)
    return out


def decide(values, bits=10):
    levels = 1 << (bits // 2)
    scale = tx.pam_scale(bits)
    return np.clip(np.rint((values / scale + levels - 1) / 2), 0, levels - 1)


def frame_figures(stream, errors, snr_db=None, bins=BINS, bits=10):
    """Per demodulated frame: largest error, wrong decisions, and for a noisy
    stream the mean error power over the channel noise."""
    cfg = stream.cfg
    figures = {}
    for index, symbol in enumerate(stream.symbols):
        frame = symbol.frame - stream.first_demod
        if frame < 0 or symbol.index == 0:
            continue
        err = errors[index]
        sent = np.array([symbol.freq[k + cfg.n // 2] for k in bins])
        data = tx.data_mask(cfg, symbol.index)[[k + cfg.n // 2 for k in bins]]
        rx = sent[None, :] + err
        wrong = (np.count_nonzero((decide(rx.real, bits) != decide(sent.real, bits)[None, :]) & data)
                 + np.count_nonzero((decide(rx.imag, bits) != decide(sent.imag, bits)[None, :])
                                    & data))
        entry = figures.setdefault(frame, dict(largest=0.0, wrong=0, power=[]))
        entry["largest"] = max(entry["largest"], float(np.max(np.abs(err) ** 2)))
        entry["wrong"] += int(wrong)
        entry["power"].append(np.abs(err) ** 2)
    for entry in figures.values():
        power = np.mean(np.concatenate(entry["power"]), axis=0)
        entry["noise"] = power * 10 ** (snr_db / 10) if snr_db is not None else None
    return figures


def preamble_figures(stream, estimate):
    """Largest error on subcarriers -2 and +2 of each demodulated preamble."""
    errors = bin_errors(stream, estimate, PREAMBLE_BINS)
    out = {}
    for index, symbol in enumerate(stream.symbols):
        frame = symbol.frame - stream.first_demod
        if frame >= 0 and symbol.index == 0:
            out[frame] = float(np.max(np.abs(errors[index]) ** 2))
    return out


def worst_after_first(figures):
    later = [f for frame, f in figures.items() if frame >= 1]
    return max(f["largest"] for f in later), sum(f["wrong"] for f in later)


def frames_for(k):
    """Frames from the lock frame to three demodulated frames after the first."""
    return (2 if k == 1 else 1) + 4


def config(n, k, bits=10):
    return tx.Config(n=n, l=n // 8, b=8, d=12, bits=bits, k=k)


# -----------------------------------------------------------------------------
# Sections
# -----------------------------------------------------------------------------
def calibrate():
    """Data-window limit: no wrong decision and the error under the limit
    after the first demodulated frame without noise, then the lowest largest
    error with a residual CFO of CAL_RESIDUAL (within 0.5 dB), then the least
    added noise in frames 2 to 4 at 5 dB. Clip limit: the lowest at which at
    most 1 % of the measured windows of an input 6 dB under full scale skip."""
    cases = [(n, k, eps) for n in (256, 2048, 4096) for k in (1, 6) for eps in (0.9, -0.6)]
    score = {c: [True, [], []] for c in LIMIT_CANDIDATES}
    for n, k, eps in cases:
        cfg = config(n, k)
        clean = Stream(cfg, frames_for(k), eps, CAL_SEEDS)
        drift = Stream(cfg, frames_for(k), eps, CAL_SEEDS, residual=CAL_RESIDUAL)
        noisy = Stream(cfg, frames_for(k), eps, CAL_SEEDS, snr_db=5.0)
        acc_clean, acc_drift, acc_noisy = search_fixed(clean), search_fixed(drift), search_fixed(noisy)
        for cand in LIMIT_CANDIDATES:
            design = Design(data_limit=cand)
            est = window_loop(clean, design, True, acc=acc_clean)
            largest, wrong = worst_after_first(frame_figures(clean, bin_errors(clean, est)))
            if wrong or db(largest) > ERROR_LIMIT_DB:
                score[cand][0] = False
            est = window_loop(drift, design, True, acc=acc_drift)
            largest, wrong = worst_after_first(frame_figures(drift, bin_errors(drift, est)))
            score[cand][1].append(db(largest) + (100.0 if wrong else 0.0))
            est = window_loop(noisy, design, True, acc=acc_noisy)
            figures = frame_figures(noisy, bin_errors(noisy, est), 5.0)
            score[cand][2].append(np.mean([figures[f]["noise"] for f in (1, 2, 3)]))
    print("1. Calibration seeds: data windows above the limit only before the first preamble; "
          f"noiseless pass, largest error after frame 1 with a residual CFO of {CAL_RESIDUAL}, "
          "added noise on -2..+2 in demodulated frames 2 to 4 at 5 dB")
    for cand, (ok, drift, noise) in score.items():
        print(f"   limit {cand:.3f}: noiseless {'pass' if ok else 'fail'}, residual CFO "
              f"{max(drift):+.1f} dB, added noise {db(np.mean(noise)):+.2f} dB")
    passing = [c for c, (ok, _, _) in score.items() if ok]
    best = min(max(score[c][1]) for c in passing)
    robust = [c for c in passing if max(score[c][1]) <= best + 0.5]
    limit = min(robust, key=lambda c: np.mean(score[c][2]))
    print(f"   chosen: data windows at every offset below {limit:.3f} subcarrier")

    skipped = {c: [0, 0] for c in CLIP_CANDIDATES}
    for n in (256, 2048):
        cfg = config(n, 6, bits=4)
        for eps in (0.3, 0.9):
            stream = Stream(cfg, frames_for(6), eps, CAL_SEEDS, backoff_db=6.0)
            for index in range(stream.first_stepped, len(stream.windows)):
                start = stream.windows[index]
                counts = stream.clip[:, start:start + n].sum(axis=1)
                for c in CLIP_CANDIDATES:
                    skipped[c][0] += int(np.count_nonzero(counts > n // c))
                    skipped[c][1] += counts.size
    for c, (skip, total) in skipped.items():
        print(f"   clip limit N/{c}: {skip} of {total} antenna windows skip at 6 dB")
    clip_div = next(c for c in CLIP_CANDIDATES
                    if skipped[c][0] <= CLIP_SKIP_ALLOWED * skipped[c][1])
    print(f"   chosen: an antenna's window with more than N/{clip_div} clipped samples "
          "gives no update")
    return Design(data_limit=limit, clip_div=clip_div)


def target_table(design):
    print("2. Target seeds, noiseless, 1024-QAM: largest error on -2..+2 per demodulated "
          "frame, then on -2 and +2 of the demodulated preambles (dB of the mean point "
          f"power), wrong decisions after frame 1 (limit {ERROR_LIMIT_DB:.1f} dB)")
    for n in (256, 2048, 4096):
        for k in (1, 6):
            cfg = config(n, k)
            for eps in (0.3, -0.3, 0.6, -0.6, 0.9, -0.9):
                stream = Stream(cfg, frames_for(k), eps, TARGET_SEEDS)
                acc = search_fixed(stream)
                rows = {"gear-up": gear_up_float(stream),
                        "window float": window_loop(stream, design, False, acc),
                        "window fixed": window_loop(stream, design, True, acc)}
                for label, est in rows.items():
                    figures = frame_figures(stream, bin_errors(stream, est))
                    pre = preamble_figures(stream, est)
                    per_frame = " ".join(f"{db(figures[f]['largest']):+6.1f}"
                                         for f in sorted(figures))
                    per_pre = " ".join(f"{db(pre[f]):+6.1f}" for f in sorted(pre))
                    _, wrong = worst_after_first(figures)
                    print(f"   N {n:4d} K {k} eps {eps:+.1f} {label:12s}: {per_frame} | "
                          f"preambles {per_pre}, wrong after frame 1: {wrong}")


def noise_table(design):
    print("3. Noise of 5 dB, target seeds: power added on -2, -1, +1, +2 over the channel "
          "noise there, dB, per demodulated frame and at the programmed gear (K 6)")
    for n in (256, 2048, 4096):
        for k in (1, 6):
            frames = frames_for(k) + (10 if k == 6 else 0)
            cfg = config(n, k)
            for eps in (0.3, 0.6, 0.9):
                stream = Stream(cfg, frames, eps, TARGET_SEEDS, snr_db=5.0)
                acc = search_fixed(stream)
                rows = (("gear-up", gear_up_float(stream)),
                        ("window fixed", window_loop(stream, design, True, acc)))
                for label, est in rows:
                    figures = frame_figures(stream, bin_errors(stream, est), 5.0)
                    text = "  ".join(f"f{f + 1} " + "/".join(f"{v:+.0f}" for v in
                                                            db(figures[f]["noise"]))
                                     for f in range(4))
                    if k == 6:
                        later = sorted(figures)[-3:]
                        steady = np.mean([figures[f]["noise"] for f in later], axis=0)
                        text += "  end " + "/".join(f"{v:+.0f}" for v in db(steady))
                    print(f"   N {n:4d} K {k} eps {eps:.1f} {label:12s}: {text}")


def residual_table(design):
    print("4. Residual CFO of the NCO, target seeds, noiseless, fixed point: largest error "
          "on -2..+2 in demodulated frames 2 to 4 (dB) and wrong 1024-QAM decisions")
    for n in (256, 4096):
        for k in (1, 6):
            cfg = config(n, k)
            for eps in (0.3, 0.9, -0.9):
                text = []
                for residual in (0.003, 0.01, 0.02, 0.05):
                    stream = Stream(cfg, frames_for(k), eps, TARGET_SEEDS, residual=residual)
                    figures = frame_figures(stream, bin_errors(stream, window_loop(
                        stream, design, True)))
                    largest, wrong = worst_after_first(figures)
                    text.append(f"{residual:.3f}: {db(largest):+6.1f}/{wrong}")
                print(f"   N {n:4d} K {k} eps {eps:+.1f}: " + "  ".join(text))


def clip_table(design):
    print("5. Full scale 6 dB over the rms of one component, 16-QAM, K 6, target seeds: "
          "clipped samples, antenna windows without an update, largest error on -2..+2 per "
          "demodulated frame (dB) and wrong 16-QAM decisions")
    for n in (256, 2048):
        cfg = config(n, 6, bits=4)
        for eps in (0.3, 0.9):
            stream = Stream(cfg, frames_for(6), eps, TARGET_SEEDS, backoff_db=6.0)
            counts = [stream.clip[:, w:w + n].sum(axis=1)
                      for w in stream.windows[stream.first_stepped:]]
            skipped = sum(int(np.count_nonzero(c > n // design.clip_div)) for c in counts)
            total = sum(c.size for c in counts)
            est = window_loop(stream, design, True)
            figures = frame_figures(stream, bin_errors(stream, est), bits=4)
            text = " ".join(f"{db(figures[f]['largest']):+6.1f}/{figures[f]['wrong']}"
                            for f in sorted(figures))
            print(f"   N {n:4d} eps {eps:.1f}: clipped {stream.clip.mean():.3f}, skipped "
                  f"{skipped} of {total}; {text}")


def step_table(design):
    print("6. DC step of 2,463 LSB in lock at the programmed gear, 30 dB: time constant and "
          "1 % settling, groups")
    for n in (256, 1024):
        cfg = config(n, 6, bits=8)
        s = SHIFT + cfg.n_code
        tau = -1.0 / np.log1p(-2.0 ** -s)
        step_frame = (11 * n // 8 + cfg.l + 3 * (1 << s)) // cfg.frame_len + 2
        settle_frames = int(np.ceil(5 * tau / cfg.frame_len)) + 1
        frames = step_frame + settle_frames
        for eps in (0.3, 0.9):
            probe = Stream(cfg, 1, eps, TARGET_SEEDS[:2], antennas=1)
            step_at = probe.lead + step_frame * cfg.frame_len + cfg.frame_len // 2
            stream = Stream(cfg, frames, eps, TARGET_SEEDS[:2], snr_db=30.0, step_at=step_at,
                            antennas=1)
            est = window_loop(stream, design, True)
            times, values = [], []
            for index, start in enumerate(stream.windows):
                if start < step_at:
                    continue
                residual = np.abs(stream.dc[:, start] - est[index])
                times.append(start + n / 2 - step_at)
                values.append(residual / DC_STEP)
            times, values = np.array(times), np.array(values)
            fit = (values[:, 0] < 0.6) & (values[:, 0] > 0.05)
            slope = np.polyfit(times[fit], np.log(values[fit].mean(axis=1)), 1)[0]
            below = times[np.argmax(np.all(values < 0.01, axis=1))]
            print(f"   N {n:4d} eps {eps:.1f}: time constant {-1 / slope:,.0f} "
                  f"(2^s {tau:,.0f}), 1 % after {below:,.0f} "
                  f"(ln(100)·2^s {np.log(100) * tau:,.0f})")


def gain_table():
    print("7. Fixed-point loop gain against 1/(K·h), largest deviation where the window gives "
          "an update (|eps| < 4)")
    for n_code in (0, 3, 4):
        n = 256 << n_code
        worst = 0.0
        for eps in np.linspace(0.0, 4.0, 8001)[:-1]:
            inc = int(round(eps * 2 ** 32 / n))
            for half in (False, True):
                e10 = abs(inc) >> (15 - n_code if half else 14 - n_code)
                gain = tables.loop_gain(e10)
                if gain is None:
                    continue
                eps_nco = inc * n / 2 ** 32
                h = dirichlet(eps_nco / 2, n // 2) if half else dirichlet(eps_nco, n)
                worst = max(worst, abs(gain * ROT_GAIN * h / 2 ** tables.GAIN_FRAC - 1))
        print(f"   N {n:4d}: {100 * worst:.2f} %")


def other_cases(design):
    print("8. Long frames, and offsets past one subcarrier after a change of N, target seeds, "
          "fixed point: largest error per demodulated frame on the four subcarriers around "
          "-eps without noise (dB), added noise there at 5 dB eight frames later")
    cases = ((256, 16, 0.9), (256, 16, -0.9), (1024, 16, 0.9), (512, 2, 1.5), (1024, 2, 3.6),
             (1024, 2, -2.4))
    for n, k, eps in cases:
        cfg = config(n, k)
        base = int(np.floor(-eps))
        bins = tuple(b for b in range(base - 1, base + 3) if b) if abs(eps) > 1 else BINS
        bins = bins[:4]
        stream = Stream(cfg, frames_for(k), eps, TARGET_SEEDS)
        est = window_loop(stream, design, True)
        figures = frame_figures(stream, bin_errors(stream, est, bins), bins=bins)
        per_frame = " ".join(f"{db(figures[f]['largest']):+6.1f}" for f in sorted(figures))
        _, wrong = worst_after_first(figures)
        noisy = Stream(cfg, frames_for(k) + 8, eps, TARGET_SEEDS[:4], snr_db=5.0)
        est = window_loop(noisy, design, True)
        noise = frame_figures(noisy, bin_errors(noisy, est, bins), 5.0, bins)
        last = noise[max(noise)]["noise"]
        print(f"   N {n:4d} K {k:2d} eps {eps:+.1f} subcarriers {bins}: {per_frame}, wrong "
              f"after frame 1: {wrong}, noise " + "/".join(f"{v:+.0f}" for v in db(last)))


def main():
    design = calibrate()
    target_table(design)
    noise_table(design)
    residual_table(design)
    clip_table(design)
    step_table(design)
    gain_table()
    other_cases(design)


if __name__ == "__main__":
    main()
