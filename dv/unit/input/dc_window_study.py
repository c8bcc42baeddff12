# =============================================================================
# dc_window_study.py : DC removal measured over the FFT windows in lock
# =============================================================================
"""Figures of a DC removal that, in lock, takes no per-sample step and
measures the residual over the FFT windows instead.

Every window placed from the complete lock step gives the sum B of its
derotated samples, which is bin 0 of its FFT and orthogonal to every data
subcarrier. A residual DC r gives B = r·exp(j·psi_c)·N·h(eps), psi_c the NCO
angle at the window centre and h(eps) = sin(pi·eps) / (N·sin(pi·eps/N)). A
preamble is measured on its two halves, each orthogonal to the even
subcarriers, which gains h(eps/2) in place of h(eps). The update
U = mu·(d + r - A) of a measured window, with d the integer estimate
subtracted over it and A the integrator after the previous update, is added
at the end of the next window. mu = min(1, E·2^-(g+n)), E the groups since
the previous measured window and g the gear of the present schedule, and
mu = 1 for the first window of the lock. The estimate is read rounded.

1. Limit on |eps| under which data windows are measured below the
   programmed gear, chosen on calibration seeds.
2. Largest error and wrong 1024-QAM decisions on subcarriers -2 to +2 per
   demodulated frame, present gear-up against the window loop, float and
   fixed point, on the target seeds.
3. Noise of 5 dB: power that the estimate adds to subcarriers -2 to +2, in
   dB of the channel noise there.
4. A DC step in lock: time constant and 1 % settling against 2^s.
5. Loop gain of the fixed-point update against 1/h over the offset.
6. Long frames, where data windows are measured at every offset, and
   offsets past one subcarrier, which a change of N in lock can bring.

Model only, no simulator. Flat channel, one antenna, k = 14, L = N/8, B 8,
D 12, residual CFO of the NCO 0.003 subcarrier, DC 4 % of full scale.
"""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "cordic"))
import cordic_model  # noqa: E402
from vzmodel import tx  # noqa: E402

CAL_SEEDS = tuple(range(81000, 81004))
TARGET_SEEDS = tuple(range(82000, 82008))
FULL_SCALE = 1 << 15
DC_LEVEL = 0.04 * FULL_SCALE
DC_STEP = 2463.0
SHIFT = 14
SEARCH_GEAR = 6
DC_FRAC = 19
RESIDUAL_CFO = 0.003
BINS = (-2, -1, 1, 2)
MASK32 = (1 << 32) - 1
HALF = 1 << (DC_FRAC - 1)

# Fixed-point update
UPDATE_FRAC = 15            # fraction bits of the stored update U
ROT_W = 26                  # rotator word, window mean with 8 fraction bits
ROT_STAGES = 14
GAIN_FRAC = 12
MU_FRAC = 16
ROM_FIRST = 32              # under 1/16 of a subcarrier the gain is 1/K
GAIN_WHOLE = 4              # offsets from 4 subcarriers on give no update
ROT_GAIN = cordic_model.gain(ROT_STAGES)
GAIN_ROM = [int(round(2 ** GAIN_FRAC * np.pi / (ROT_GAIN * np.sin(np.pi * (2 * i + 1) / 1024))))
            for i in range(ROM_FIRST, 256)]
GAIN_SMALL = int(round(2 ** GAIN_FRAC / ROT_GAIN))

# 1024-QAM: half the level spacing, and the largest error allowed after the
# first demodulated frame, 6 dB under it
HALF_SPACING = tx.pam_scale(10)
ERROR_LIMIT_DB = 20 * np.log10(HALF_SPACING) - 6.0

# Below the programmed gear a data window is measured while |eps| is under
# the limit chosen here. A lone preamble must keep mu at or under 1/8 at the
# programmed gear, so that the decay per frame is within 7 % of (1 - 2^-s)^T.
CANDIDATES = (0.5, 0.625, 0.75, 1.0)
SPACING = 3


def db(value):
    return 10.0 * np.log10(np.maximum(value, 1e-30))


# -----------------------------------------------------------------------------
# Streams
# -----------------------------------------------------------------------------
class Stream:
    """Frames of one configuration after a lead-in of 2N + 64 groups, one
    antenna per seed, with a carrier offset, DC and optional noise."""

    def __init__(self, cfg, frames, eps, seeds, snr_db=None, step_at=None):
        n = cfg.n
        self.cfg, self.eps, self.seeds = cfg, eps, seeds
        self.lead = 2 * n + 64
        self.lock = self.lead + 11 * n // 8 + cfg.l
        rows, dc = [], []
        for seed in seeds:
            samples, symbols = tx.Transmitter(seed).frames([cfg] * frames)
            rows.append(np.concatenate([np.zeros(self.lead, complex), samples]))
            rng = np.random.default_rng(seed + 7)
            dc.append(DC_LEVEL * np.exp(2j * np.pi * rng.random()))
        self.symbols = symbols
        signal = np.array(rows)
        length = signal.shape[1]
        t = np.arange(length)
        self.scale = tx.time_scale(n)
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

        # NCO from lock, with the residual CFO of the coarse estimate
        self.inc = int(round((eps + RESIDUAL_CFO) * 2 ** 32 / n))
        phase = (-self.inc * (t - self.lock)) % (1 << 32)
        self.phase = np.where(t >= self.lock, phase, 0)
        self.turn = np.exp(2j * np.pi * self.phase / 2 ** 32)

        # windows 8 samples before the prefix end, and the symbols measured
        # from the lock step on: the first region is data symbol 1 of frame 0
        # and the symbol issued two after it completes the step
        offset = max(0, cfg.l - 8)
        self.windows = [s.start + self.lead + offset for s in symbols]
        self.measured = list(range(3, len(symbols)))
        self.first_demod = 2 if cfg.k == 1 else 1

    def centre_angle(self, group):
        """NCO angle half a group before the given one, 16 bits as the
        rotator takes it."""
        psi = (int(self.phase[group]) + (self.inc >> 1)) & MASK32
        return psi >> 16


# -----------------------------------------------------------------------------
# Removal models
# -----------------------------------------------------------------------------
def search_fixed(stream):
    """Integer integrator after the per-sample steps of the search gear."""
    s = SEARCH_GEAR + stream.cfg.n_code
    acc_i = np.zeros(len(stream.seeds), np.int64)
    acc_q = np.zeros(len(stream.seeds), np.int64)
    for t in range(stream.lock):
        y_i = stream.x_i[:, t] - ((acc_i + HALF) >> DC_FRAC)
        y_q = stream.x_q[:, t] - ((acc_q + HALF) >> DC_FRAC)
        acc_i += y_i << (DC_FRAC - s)
        acc_q += y_q << (DC_FRAC - s)
    return acc_i, acc_q


def gear_schedule(stream):
    """Gear of every group: the search gear until lock, then each gear for
    2^(g+n) groups up to k."""
    n_code = stream.cfg.n_code
    gears = np.full(stream.x.shape[1], SEARCH_GEAR, np.int64)
    t = stream.lock
    for gear in range(SEARCH_GEAR, SHIFT):
        gears[t:t + (1 << (gear + n_code))] = gear
        t += 1 << (gear + n_code)
    gears[t:] = SHIFT
    return gears


def gear_up_float(stream):
    """Estimate per sample of the present removal, stepping at every sample
    with the gear of the schedule."""
    gains = 2.0 ** -(gear_schedule(stream) + stream.cfg.n_code)
    est = np.zeros(len(stream.seeds), complex)
    out = np.empty_like(stream.x)
    for t in range(stream.x.shape[1]):
        out[:, t] = est
        est += (stream.x[:, t] - est) * gains[t]
    return out


def window_sum_fixed(stream, index, d_i, d_q):
    """Sums of the TD bus samples over the two halves of a window, with the
    CORDIC, gain and saturation of the stage."""
    n = stream.cfg.n
    start = stream.windows[index]
    span = slice(start, start + n)
    y_i = np.clip(stream.x_i[:, span] - d_i[:, None], -32768, 32767)
    y_q = np.clip(stream.x_q[:, span] - d_q[:, None], -32768, 32767)
    angle = (stream.phase[span] >> 16).astype(np.int64)
    angle = np.where(angle >= 32768, angle - 65536, angle)
    angle = np.broadcast_to(angle, y_i.shape)
    ox, oy, _ = cordic_model.cordic(y_i.ravel(), y_q.ravel(), angle.ravel(),
                                    np.ones(y_i.size, bool), 18, 16, 16)
    ti = np.clip((ox * 79594 + (1 << 16)) >> 17, -32768, 32767).reshape(y_i.shape)
    tq = np.clip((oy * 79594 + (1 << 16)) >> 17, -32768, 32767).reshape(y_i.shape)
    half = n // 2
    return ((ti[:, :half].sum(axis=1), tq[:, :half].sum(axis=1)),
            (ti[:, half:].sum(axis=1), tq[:, half:].sum(axis=1)))


def loop_gain_fixed(e10):
    """Gain 1/(K·h) in GAIN_FRAC bits for |eps|·1024 = e10 (half of it for
    a preamble), or None where the window gives no update: from 4 on, and
    within 1/16 of a non-zero integer."""
    whole, frac = e10 >> 10, e10 & 1023
    index = min(frac, 1023 - frac) >> 1
    if whole >= GAIN_WHOLE:
        return None
    if index < ROM_FIRST:
        if whole or frac >= 512:
            return None
        return GAIN_SMALL
    gain = (e10 * GAIN_ROM[index - ROM_FIRST]) >> 10
    return -gain if whole & 1 else gain


def dirichlet(eps, n):
    if abs(eps) < 1e-12:
        return 1.0
    return np.sin(np.pi * eps) / (n * np.sin(np.pi * eps / n))


def window_loop(stream, data_limit, spacing, fixed, acc=None):
    """Estimate in force over every symbol window with the window loop after
    lock, one complex value per run and window.

    The gear g follows the schedule of the present removal. A measured window
    takes the gain mu = min(1, E·2^-(g+n)), E the groups since the start of
    the previous measured window, and 1 for the first one after lock. A
    preamble is measured on its two halves. A data window is measured while
    |eps| < data_limit, before the first preamble of the lock, or when the
    last preamble spacing exceeds 2^(k+n-spacing) groups."""
    cfg = stream.cfg
    n, n_code = cfg.n, cfg.n_code
    runs = len(stream.seeds)
    gears = gear_schedule(stream)
    if acc is None:
        acc = search_fixed(stream)
    acc_i, acc_q = acc[0].copy(), acc[1].copy()
    upd_i = np.zeros(runs, np.int64)
    upd_q = np.zeros(runs, np.int64)
    if fixed:
        est = ((acc_i + HALF) >> DC_FRAC) + 1j * ((acc_q + HALF) >> DC_FRAC)
    else:
        est = (acc_i + 1j * acc_q) / 2.0 ** DC_FRAC
        upd = np.zeros(runs, complex)
    eps_nco = stream.inc * n / 2 ** 32
    abs_inc = abs(stream.inc)
    data_on = abs(eps_nco) < data_limit
    last_start, last_preamble, preamble_gap = None, None, None
    in_force = [None] * len(stream.windows)
    for index in range(stream.measured[0]):
        in_force[index] = est.copy()
    for index in stream.measured:
        start = stream.windows[index]
        preamble = stream.symbols[index].index == 0
        in_force[index] = est.copy()
        long_frames = preamble_gap is not None and preamble_gap > 1 << (SHIFT + n_code - spacing)
        measure = preamble or data_on or last_preamble is None or long_frames
        gear = int(gears[start + n - 1])
        if measure:
            # with data windows off, the first preamble replaces what the
            # data windows before it measured
            first_alone = preamble and last_preamble is None and not data_on
            elapsed = None if last_start is None or first_alone else start - last_start
            last_start = start
            if preamble:
                if last_preamble is not None:
                    preamble_gap = start - last_preamble
                last_preamble = start
        if fixed:
            (a_i, a_q), (b_i, b_q) = window_sum_fixed(stream, index, (acc_i + HALF) >> DC_FRAC,
                                                      (acc_q + HALF) >> DC_FRAC)
            # The update of the window before is added at this window's end.
            # The next update is taken against A - d, d the integer estimate
            # subtracted over this window.
            d_i, d_q = (acc_i + HALF) >> DC_FRAC, (acc_q + HALF) >> DC_FRAC
            acc_i += upd_i << (DC_FRAC - UPDATE_FRAC)
            acc_q += upd_q << (DC_FRAC - UPDATE_FRAC)
            ahead_i = (acc_i - (d_i << DC_FRAC)) >> (DC_FRAC - UPDATE_FRAC)
            ahead_q = (acc_q - (d_q << DC_FRAC)) >> (DC_FRAC - UPDATE_FRAC)
            est = ((acc_i + HALF) >> DC_FRAC) + 1j * ((acc_q + HALF) >> DC_FRAC)
            e10 = abs_inc >> (15 - n_code) if preamble else abs_inc >> (14 - n_code)
            gain = loop_gain_fixed(e10) if measure else None
            if gain is None:
                upd_i[:] = 0
                upd_q[:] = 0
                continue
            mu = 1 << MU_FRAC if elapsed is None else min(1 << MU_FRAC,
                                                          (elapsed << MU_FRAC) >> (gear + n_code))
            if preamble:
                parts = []
                halves = (((a_i, a_q), start + n // 4), ((b_i, b_q), start + 3 * n // 4))
                for (s_i, s_q), centre in halves:
                    angle = -stream.centre_angle(centre) & 0xFFFF
                    angle = angle - 65536 if angle >= 32768 else angle
                    parts.append(cordic_model.cordic(s_i >> n_code, s_q >> n_code,
                                                     np.full(runs, angle), np.ones(runs, bool),
                                                     ROT_W, 16, ROT_STAGES))
                r_i = parts[0][0] + parts[1][0]
                r_q = parts[0][1] + parts[1][1]
            else:
                angle = -stream.centre_angle(start + n // 2) & 0xFFFF
                angle = angle - 65536 if angle >= 32768 else angle
                r_i, r_q, _ = cordic_model.cordic((a_i + b_i) >> n_code, (a_q + b_q) >> n_code,
                                                  np.full(runs, angle), np.ones(runs, bool),
                                                  ROT_W, 16, ROT_STAGES)
            # r·G has 8 + GAIN_FRAC fraction bits, the update UPDATE_FRAC
            shift = 8 + GAIN_FRAC - UPDATE_FRAC
            upd_i = (((r_i * gain >> shift) - ahead_i) * mu) >> MU_FRAC
            upd_q = (((r_q * gain >> shift) - ahead_q) * mu) >> MU_FRAC
        else:
            turn = stream.turn[start:start + n]
            part = (stream.x[:, start:start + n] - est[:, None]) * turn
            est = est + upd
            if not measure:
                upd = np.zeros(runs, complex)
                continue
            if preamble:
                half = n // 2
                residual = 0
                for offset in (0, half):
                    psi = 2 * np.pi * ((int(stream.phase[start + offset + n // 4])
                                        + stream.inc / 2) / 2 ** 32)
                    total = part[:, offset:offset + half].sum(axis=1)
                    residual = residual + total * np.exp(-1j * psi)
                residual = residual / (n * dirichlet(eps_nco / 2, n // 2))
            else:
                psi = 2 * np.pi * ((int(stream.phase[start + n // 2]) + stream.inc / 2) / 2 ** 32)
                residual = part.sum(axis=1) * np.exp(-1j * psi) / (n * dirichlet(eps_nco, n))
            mu = 1.0 if elapsed is None else min(1.0, elapsed * 2.0 ** -(gear + n_code))
            upd = (residual - upd) * mu
    return in_force


# -----------------------------------------------------------------------------
# Errors on the subcarriers next to DC
# -----------------------------------------------------------------------------
def bin_errors(stream, estimate, bins=BINS):
    """Error of every symbol window on BINS, relative to the channel there.

    estimate is a list of per-run constants (window loop) or the per-sample
    array (gear-up). Returns (windows, runs, bins) complex."""
    n = stream.cfg.n
    out = np.zeros((len(stream.windows), len(stream.seeds), len(bins)), complex)
    t_all = np.arange(n)
    for index, start in enumerate(stream.windows):
        span = slice(start, start + n)
        turn = stream.turn[span]
        if isinstance(estimate, list):
            left = (stream.dc[:, span] - estimate[index][:, None]) * turn
        else:
            left = (stream.dc[:, span] - estimate[:, span]) * turn
        spectrum = np.fft.fft(left, axis=1)
        body = stream.symbols[index].start + stream.lead + stream.cfg.l
        for b, k in enumerate(bins):
            t = np.arange(start, start + n)
            tone = (stream.scale / n * np.exp(2j * np.pi * k * (t - body) / n)
                    * np.exp(2j * np.pi * stream.eps * t / n) * turn)
            channel = np.sum(tone * np.exp(-2j * np.pi * k * t_all / n))
            out[index, :, b] = spectrum[:, k % n] / channel
    return out


def decide(values, bits=10):
    levels = 1 << (bits // 2)
    scale = tx.pam_scale(bits)
    index = np.clip(np.rint((values / scale + levels - 1) / 2), 0, levels - 1)
    return index


def frame_figures(stream, errors, snr_db=None, bins=BINS):
    """Per demodulated frame: largest error (dB), wrong decisions, and for a
    noisy stream the mean error power over the channel noise (dB)."""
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
        wrong = (np.count_nonzero((decide(rx.real) != decide(sent.real)[None, :]) & data)
                 + np.count_nonzero((decide(rx.imag) != decide(sent.imag)[None, :]) & data))
        entry = figures.setdefault(frame, dict(largest=0.0, wrong=0, power=[]))
        entry["largest"] = max(entry["largest"], float(np.max(np.abs(err) ** 2)))
        entry["wrong"] += int(wrong)
        entry["power"].append(np.abs(err) ** 2)
    for entry in figures.values():
        power = np.mean(np.concatenate(entry["power"]), axis=0)
        entry["noise"] = power * 10 ** (snr_db / 10) if snr_db is not None else None
    return figures


def worst_after_first(figures):
    later = [f for frame, f in figures.items() if frame >= 1]
    return max(f["largest"] for f in later), sum(f["wrong"] for f in later)


# -----------------------------------------------------------------------------
# Sections
# -----------------------------------------------------------------------------
def frames_for(k):
    """Frames from the lock frame to three demodulated frames after the first."""
    return (2 if k == 1 else 1) + 4


def calibrate():
    """Picks the data-window limit on the calibration seeds: no wrong decision
    and the error under ERROR_LIMIT_DB after the first demodulated frame
    without noise, then the least added noise at 5 dB."""
    cases = [(n, k, eps) for n in (256, 4096) for k in (1, 6) for eps in (0.9, -0.6)]
    score = {c: [True, []] for c in CANDIDATES}
    for n, k, eps in cases:
        cfg = tx.Config(n=n, l=n // 8, b=8, d=12, bits=10, k=k)
        clean = Stream(cfg, frames_for(k), eps, CAL_SEEDS)
        noisy = Stream(cfg, frames_for(k), eps, CAL_SEEDS, snr_db=5.0)
        acc_clean, acc_noisy = search_fixed(clean), search_fixed(noisy)
        for cand in CANDIDATES:
            est = window_loop(clean, cand, SPACING, True, acc=acc_clean)
            largest, wrong = worst_after_first(frame_figures(clean, bin_errors(clean, est)))
            if wrong or db(largest) > ERROR_LIMIT_DB:
                score[cand][0] = False
            est = window_loop(noisy, cand, SPACING, True, acc=acc_noisy)
            figures = frame_figures(noisy, bin_errors(noisy, est), 5.0)
            score[cand][1].append(np.mean([figures[f]["noise"] for f in (1, 2, 3)]))
    print("1. Calibration seeds: noiseless pass, added noise on -2..+2 in demodulated "
          "frames 2 to 4 at 5 dB (mean ratio to the channel noise)")
    for cand, (ok, noise) in score.items():
        print(f"   data windows below |eps| {cand:.3f}: noiseless "
              f"{'pass' if ok else 'fail'}, added noise {db(np.mean(noise)):+.1f} dB")
    passing = [c for c, (ok, _) in score.items() if ok]
    choice = min(passing, key=lambda c: np.mean(score[c][1]))
    print(f"   chosen: data windows below the programmed gear while |eps| < {choice:.3f}")
    return choice


def target_table(choice):
    print("2. Target seeds, noiseless, 1024-QAM: largest error on -2..+2 per "
          "demodulated frame (dB of the mean point power), wrong decisions after "
          f"frame 1 (limit {ERROR_LIMIT_DB:.1f} dB)")
    for n in (256, 4096):
        for k in (1, 6):
            cfg = tx.Config(n=n, l=n // 8, b=8, d=12, bits=10, k=k)
            for eps in (0.3, -0.3, 0.6, -0.6, 0.9, -0.9):
                stream = Stream(cfg, frames_for(k), eps, TARGET_SEEDS)
                acc = search_fixed(stream)
                rows = {"gear-up": gear_up_float(stream),
                        "window float": window_loop(stream, choice, SPACING, False, acc),
                        "window fixed": window_loop(stream, choice, SPACING, True, acc)}
                for label, est in rows.items():
                    figures = frame_figures(stream, bin_errors(stream, est))
                    per_frame = " ".join(f"{db(figures[f]['largest']):+6.1f}"
                                         for f in sorted(figures))
                    _, wrong = worst_after_first(figures)
                    print(f"   N {n:4d} K {k} eps {eps:+.1f} {label:12s}: {per_frame}, "
                          f"wrong after frame 1: {wrong}")


def noise_table(choice):
    print("3. Noise of 5 dB, target seeds: power added on -2, -1, +1, +2 over the "
          "channel noise there, dB, per demodulated frame and at the programmed gear")
    for n in (256, 4096):
        for k in (1, 6):
            frames = frames_for(k) + (10 if k == 6 else 0)
            cfg = tx.Config(n=n, l=n // 8, b=8, d=12, bits=10, k=k)
            for eps in (0.3, 0.6, 0.9):
                stream = Stream(cfg, frames, eps, TARGET_SEEDS, snr_db=5.0)
                acc = search_fixed(stream)
                rows = (("gear-up", gear_up_float(stream)),
                        ("window fixed", window_loop(stream, choice, SPACING, True, acc)))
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


def step_table(choice):
    print("4. DC step of 2,463 LSB in lock at the programmed gear, 30 dB: time constant "
          "and 1 % settling, groups")
    for n in (256, 1024):
        cfg = tx.Config(n=n, l=n // 8, b=8, d=12, bits=8, k=6)
        s = SHIFT + cfg.n_code
        tau = -1.0 / np.log1p(-2.0 ** -s)
        ramp = ((1 << SHIFT) - (1 << SEARCH_GEAR)) << cfg.n_code
        step_frame = (11 * n // 8 + cfg.l + ramp) // cfg.frame_len + 2
        settle_frames = int(np.ceil(5 * tau / cfg.frame_len)) + 1
        frames = step_frame + settle_frames
        for eps in (0.3, 0.9):
            probe = Stream(cfg, 1, eps, TARGET_SEEDS[:2])
            step_at = probe.lead + step_frame * cfg.frame_len + cfg.frame_len // 2
            stream = Stream(cfg, frames, eps, TARGET_SEEDS[:2], snr_db=30.0, step_at=step_at)
            est = window_loop(stream, choice, SPACING, True)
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
    print("5. Fixed-point loop gain against 1/(K·h), largest deviation where the "
          "window gives an update (|eps| < 4)")
    for n_code in (0, 4):
        n = 256 << n_code
        worst = 0.0
        for eps in np.linspace(0.0, 4.0, 8001)[:-1]:
            inc = int(round(eps * 2 ** 32 / n))
            for half in (False, True):
                e10 = abs(inc) >> (15 - n_code if half else 14 - n_code)
                gain = loop_gain_fixed(e10)
                if gain is None:
                    continue
                eps_nco = inc * n / 2 ** 32
                h = dirichlet(eps_nco / 2, n // 2) if half else dirichlet(eps_nco, n)
                worst = max(worst, abs(gain * ROT_GAIN * h / 2 ** GAIN_FRAC - 1))
        print(f"   N {n:4d}: {100 * worst:.2f} %")


def other_cases(choice):
    print("6. Long frames, and offsets past one subcarrier after a change of N, target "
          "seeds, fixed point: largest error per demodulated frame on the four "
          "subcarriers around -eps without noise (dB), added noise there at 5 dB "
          "eight frames later")
    cases = ((256, 16, 0.9), (256, 16, -0.9), (1024, 16, 0.9), (512, 2, 1.5), (1024, 2, 3.6),
             (1024, 2, -2.4))
    for n, k, eps in cases:
        cfg = tx.Config(n=n, l=n // 8, b=8, d=12, bits=10, k=k)
        base = int(np.floor(-eps))
        bins = tuple(b for b in range(base - 1, base + 3) if b) if abs(eps) > 1 else BINS
        bins = bins[:4]
        stream = Stream(cfg, frames_for(k), eps, TARGET_SEEDS)
        est = window_loop(stream, choice, SPACING, True)
        figures = frame_figures(stream, bin_errors(stream, est, bins), bins=bins)
        per_frame = " ".join(f"{db(figures[f]['largest']):+6.1f}" for f in sorted(figures))
        _, wrong = worst_after_first(figures)
        noisy = Stream(cfg, frames_for(k) + 8, eps, TARGET_SEEDS[:4], snr_db=5.0)
        est = window_loop(noisy, choice, SPACING, True)
        noise = frame_figures(noisy, bin_errors(noisy, est, bins), 5.0, bins)
        last = noise[max(noise)]["noise"]
        print(f"   N {n:4d} K {k:2d} eps {eps:+.1f} subcarriers {bins}: {per_frame}, wrong "
              f"after frame 1: {wrong}, noise " + "/".join(f"{v:+.0f}" for v in db(last)))


def main():
    choice = calibrate()
    target_table(choice)
    noise_table(choice)
    step_table(choice)
    gain_table()
    other_cases(choice)


if __name__ == "__main__":
    main()
