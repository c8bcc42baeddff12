#!/usr/bin/env python3
# =============================================================================
# pilot_commit_study.py : calibration of the pilot commit test
# =============================================================================

import argparse
import itertools
import math
import multiprocessing
import os
import pathlib
import sys

# one thread per worker, so that --jobs bounds the load
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from vzmodel import channel, demap, rx, tx  # noqa: E402
from vzmodel import chest as ch  # noqa: E402
from vzmodel.tx import Config, Transmitter  # noqa: E402

from track_gate_study import L2  # noqa: E402

# criterion, fixed before the study: in every cell of clean symbols on a
# static channel at most P_MISS are not committed; Q_DROP is a multiple of
# Q_STEP, and the commit level of a noiseless frame lies CAP_MARGIN below the
# lowest pilot S/N of a clean symbol of the noiseless frames
P_MISS = 1e-3
Q_STEP = 256
CAP_MARGIN = 2048

# held-out realizations: generator seeds no test uses
CAL_SET = 8461
CHECK_SET = 8462

# float cells of clean symbols
SIZES = (256, 1024, 4096)
SPACINGS = (6, 12, 24)
ANTENNAS = (1, 2, 4)
SNRS = (0, 5, 10, 20, 30, 40)
V_STATES = (65536, 21845)
CHANNELS = ("flat", "exponential")
TRIALS = 20_000
TRIALS_SHORT = 2_000
BATCH = 500
POOL = 2000

# bit-exact frames: N, L, D, antennas
FRAMES = [(256, 32, 12, 2), (256, 32, 24, 1), (256, 32, 6, 4), (1024, 128, 12, 2),
          (2048, 256, 6, 2), (4096, 512, 6, 4), (4096, 512, 24, 1)]
BITS = (4, 10)
LINKS = ("flat", "two_path")
# SNR of the noisy data symbols in dB, and the noise patterns of frame 1:
# K, noisy symbols, later clean symbols
LEVELS = tuple(range(-15, 65, 5))
PATTERNS = [(6, (3, 4), (5, 6)), (3, (1,), (2, 3))]
# release, the usable gate as the commit test, the noise test, the noise
# test with the noise state held, and the last with the trackers held as
# well (diagnostic)
RULES = ("release", "usable", "noise", "hold", "frozen")
NO_ANSWER = -(1 << 40)


# -----------------------------------------------------------------------------
# Estimator with the commit test
# -----------------------------------------------------------------------------
class CommitChest(ch.Chest):
    """Estimator model whose data symbols commit their pilots only when they pass.

    A symbol that fails leaves the grid words of its stagger phase and the
    phase's labels R, P, b and v as they were before it. Everything else,
    its trackers and its noise measurement included, follows the model.
    """

    def __init__(self, num_ant, log2_nmax, rule, s_cap=None, q_drop=None):
        self.rule = rule
        self.s_cap = s_cap
        self.q_drop = q_drop
        super().__init__(num_ant, log2_nmax)

    def reset(self):
        super().reset()
        self.noise_ref = 0
        self.signal_ref = 0
        self.bexp_pre = 0

    def symbol(self, desc, r, ant_en, tf_shift, floor):
        na = self.num_ant
        bexp = ((int(desc["bexp"]) + 32) % 64) - 32
        en = [bool((ant_en >> a) & 1) for a in range(na)]
        lam = [ch._wrap(v + 2048 * (self.bexp_ref - bexp), 20) for v in self.lam]
        weigh = self.weigh and en == self.en_last
        u = (ch.weight_shifts(lam, ch.log2_q10(floor), en) if weigh
             else np.zeros(na, dtype=np.int64))
        saved = (self.ram.copy(), self.ram_q.copy(), list(self.lab_r), list(self.lab_p),
                 list(self.lab_b), list(self.lab_v), self.g_exp, self.r_rate, self.p_rate)

        out = super().symbol(desc, r, ant_en, tf_shift, floor)

        # preamble noise and signal per subcarrier
        live = [a for a in range(na) if en[a]]
        if desc["sym"] == 0 and "a_sum" in out:
            e_all = sum(out["e_sum"][a] >> int(u[a]) for a in live)
            a_all = sum(out["a_sum"][a] >> int(u[a]) for a in live)
            count = ch.log2_q10(out["n_stat"])
            self.noise_ref = ch.log2_q10(e_all) - count
            self.signal_ref = ch.log2_q10(max(a_all - e_all, 0)) - count
            self.bexp_pre = bexp
            return out
        if "usable" not in out:
            return out

        # pilot noise of the symbol against the preamble
        stagger = (desc["sym"] - 1) % 3
        e_all = sum(out["e_sum"][a] >> int(u[a]) for a in live)
        noise = (ch.log2_q10(e_all) - ch.log2_q10(out["n_stat"])
                 - ch.log2_q10(65536 + saved[5][stagger]) + 16384)
        shift = 2048 * (self.bexp_pre - bexp)
        limit = max(self.noise_ref, self.signal_ref - self.s_cap) + shift + self.q_drop
        out["pilot_snr"] = self.signal_ref + shift - noise
        if self.rule == "release":
            out["commit"] = True
            return out
        if self.rule == "usable":
            keep = out["usable"]
        else:
            keep = noise <= limit
        out["commit"] = keep
        if not keep:
            self.ram, self.ram_q = saved[0], saved[1]
            for index, labels in enumerate((self.lab_r, self.lab_p, self.lab_b, self.lab_v)):
                labels[stagger] = saved[2 + index][stagger]
            if self.rule in ("hold", "frozen"):
                self.lam = lam
                self.g_exp = saved[6]
            if self.rule == "frozen":
                self.r_post, self.p_post = out["r_pred"], out["p_pred"]
                self.r_rate, self.p_rate = saved[7], saved[8]
        return out


# -----------------------------------------------------------------------------
# Float draws of clean symbols
# -----------------------------------------------------------------------------
def channel_pool(rng, kind, n, even, cols):
    """Band power over the even subcarriers and the values at the pilots.

    Flat channels are drawn per trial and carry None here. Exponential
    channels of unit mean power are drawn once per cell and shared.
    """
    if kind == "flat":
        return None
    taps = np.zeros((POOL, n), dtype=complex)
    for row in taps:
        path = channel.exponential_pdp(rng, n // 8, n / 32.0, paths=min(channel.PATHS, n // 8))
        np.add.at(row, path.delays, path.taps)
    # the response of Multipath in natural subcarrier order
    pool = np.fft.fftshift(np.fft.fft(taps, axis=1), axes=1)
    return (np.abs(pool[:, even]) ** 2).sum(axis=1), pool[:, cols]


def float_cell(args):
    """Reference noise less pilot noise of clean symbols of stagger phase 0.

    The preamble sums are drawn from their moments (the noise sums as Gamma
    variables, the cross term of A as a normal one), the pilots one by one.
    """
    set_seed, index, n, dsp, num_ant, snr_db, kind, v, trials, s_cap = args
    rng = np.random.default_rng([set_seed, index])
    gsp = dsp // 3
    ku = 13 * n // 32
    k = np.arange(-n // 2, n // 2)
    used = (np.abs(k) >= 1) & (np.abs(k) <= ku)
    even = np.nonzero(used & (k % 2 == 0))[0]
    odd = np.nonzero(used & (k % 2 != 0))[0]
    grid = np.arange(-ku, ku + 1, gsp)
    cols = grid[(np.mod(grid // gsp, 3) == 0) & (grid != 0)] + n // 2
    pool = channel_pool(rng, kind, n, even, cols)
    amp = 2.0 ** 12
    sigma = 10.0 ** (-snr_db / 20.0)
    out_d = []
    for start in range(0, trials, BATCH):
        size = min(BATCH, trials - start)
        if pool is None:
            gain = rng.uniform(0.5, 1.2, size=(size, num_ant, 1))
            hp = gain * np.exp(2j * np.pi * rng.uniform(size=(size, num_ant, 1))) \
                * np.ones(cols.size)
            power = gain[:, :, 0] ** 2 * even.size
        else:
            pick = rng.integers(0, POOL, size=(size, num_ant))
            power = pool[0][pick]
            hp = pool[1][pick]

        # preamble noise and signal per subcarrier
        cross = rng.normal(size=power.shape) * sigma * np.sqrt(2 * power)
        noise_even = sigma ** 2 * rng.gamma(even.size, size=power.shape)
        noise_odd = sigma ** 2 * rng.gamma(odd.size, size=power.shape)
        a_all = np.round(amp ** 2 * (power + cross + noise_even)).sum(axis=1).astype(np.int64)
        e_all = np.round(amp ** 2 * noise_odd).sum(axis=1).astype(np.int64)
        count = ch.log2_q10(even.size)
        ref = np.maximum(L2(e_all) - count, L2(np.maximum(a_all - e_all, 0)) - count - s_cap)

        # pilot noise of a data symbol against a stored value of noise ratio v
        shape = hp.shape
        white = (rng.normal(size=shape) + 1j * rng.normal(size=shape)) / math.sqrt(2)
        stored = (rng.normal(size=shape) + 1j * rng.normal(size=shape)) / math.sqrt(2)
        ls = np.round(amp * (hp + sigma * white))
        hs = np.round(amp * (hp + sigma * math.sqrt(v / 65536) * stored))
        e_sum = np.floor((np.abs(ls - hs) ** 2).sum(axis=(1, 2))).astype(np.int64)
        noise = L2(e_sum) - ch.log2_q10(cols.size) - ch.log2_q10(65536 + v) + 16384
        out_d.append(ref - noise)
    return np.concatenate(out_d)


def float_cells():
    return list(itertools.product(SIZES, SPACINGS, ANTENNAS, SNRS, CHANNELS, V_STATES))


def float_run(set_seed, trials, s_cap, jobs):
    todo = [(set_seed, i, *c, trials, s_cap) for i, c in enumerate(float_cells())]
    with multiprocessing.Pool(jobs) as pool:
        return dict(zip(float_cells(), pool.map(float_cell, todo, chunksize=1)))


def misses(d, q_drop):
    return int(np.count_nonzero(d < -q_drop)), d.size


# -----------------------------------------------------------------------------
# Bit-exact frames
# -----------------------------------------------------------------------------
def windows_of(rows, symbols, num_ant, backoff):
    """Quantized FFT input of every symbol, fixed placement."""
    i, q = tx.quantize(rows)
    samples = i + 1j * q
    out = []
    for seq, sym in enumerate(symbols):
        n = sym.cfg.n
        start = sym.body_start - backoff
        window = np.zeros((num_ant, n), dtype=complex)
        window[: rows.shape[0]] = samples[:, start: start + n]
        desc = dict(seq=seq, frame=sym.frame, sym=sym.index, tag=1,
                    n_code=sym.cfg.n_code, l_code=sym.cfg.l_code, d_code=sym.cfg.d_code,
                    m_code=sym.cfg.m_code, move=0, flags=0)
        out.append((desc, window))
    return out


def frame_job(args):
    """Decisions and commit results of every rule on one stimulus.

    Noise of the given SNR is added to the whole of the noisy data symbols on
    every antenna. Returns per rule {(frame, j): (wrong, decisions, (commit,
    pilot S/N))}, where a soft bit of zero counts as wrong.
    """
    (set_seed, index, (n, l, d, num_ant), bits, k, frames, link, snr, drift,
     noisy, level, s_cap, q_drop) = args
    rng = np.random.default_rng([set_seed, index])
    cfg = Config(n=n, l=l, b=8, d=d, bits=bits, k=k)
    samples, symbols = Transmitter(int(rng.integers(1 << 30))).frames([cfg] * frames)
    if link == "flat":
        paths = [channel.Multipath(np.zeros(1, dtype=np.int64),
                                   np.array([rng.uniform(0.5, 1.2)
                                             * np.exp(2j * np.pi * rng.uniform())]))
                 for _ in range(num_ant)]
    else:
        paths = channel.two_path(rng, num_ant)
    rows = channel.Link(paths, snr_db=snr, drift=drift,
                        seed=int(rng.integers(1 << 30))).apply(
        channel.pad(samples, after=2 * cfg.symbol_len))
    if level is not None:
        sigma = tx.INPUT_RMS * 10.0 ** (-level / 20.0)
        for sym in symbols:
            if (sym.frame, sym.index) in noisy:
                part = rows[:, sym.start: sym.end]
                part += sigma * (rng.normal(size=part.shape) + 1j * rng.normal(size=part.shape))
    windows = windows_of(rows, symbols, num_ant, min(l // 2, 16))
    result = {}
    for rule in RULES:
        chain = rx.Chain(rx.Settings(num_ant=num_ant, log2_nmax=12, ant_en=(1 << num_ant) - 1))
        chain.estimator = Recorder(num_ant, 12, rule, s_cap, q_drop)
        rows_out = {}
        for (desc, window), sym in zip(windows, symbols):
            out = chain.window(desc, window)
            if sym.index == 0:
                continue
            llr = np.array([demap.unpack_llr(b.data, bits) for b in out.beats]).reshape(-1)
            wrong = np.count_nonzero(llr == 0) + np.count_nonzero((llr < 0) != (sym.bits == 1))
            rows_out[(sym.frame, sym.index)] = (int(wrong), int(llr.size), chain.estimator.last)
        result[rule] = rows_out
    return result


class Recorder(CommitChest):
    """CommitChest that keeps the commit result and pilot S/N of its last symbol."""

    def symbol(self, desc, r, ant_en, tf_shift, floor):
        out = super().symbol(desc, r, ant_en, tf_shift, floor)
        self.last = (out.get("commit"), out.get("pilot_snr", NO_ANSWER))
        return out


def frame_run(todo, jobs):
    with multiprocessing.Pool(jobs) as pool:
        return pool.map(frame_job, todo, chunksize=1)


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def db(q10):
    return q10 * 10 * math.log10(2) / 1024


def noiseless_floor(set_seed, jobs, s_cap, q_drop):
    """Lowest pilot S/N of a clean data symbol over the noiseless frames."""
    todo = [(set_seed, i, f, bits, 6, 2, link, None, 0.0, set(), None, s_cap, q_drop)
            for i, (f, bits, link) in enumerate(itertools.product(FRAMES, BITS, LINKS))]
    lows = []
    for (f, bits, link), res in zip(itertools.product(FRAMES, BITS, LINKS),
                                    frame_run(todo, jobs)):
        values = [row[2][1] for row in res["release"].values() if row[2][1] != NO_ANSWER]
        lows.append((min(values), f, bits, link))
    return min(lows), lows


def protection(set_seed, jobs, s_cap, q_drop):
    """Later clean symbols of a noiseless frame after noisy data symbols.

    Each count is the excess of wrong decisions of the later symbols over
    the same stimulus without the noise, summed over the links.
    """
    keys = list(itertools.product(PATTERNS, FRAMES, BITS, LINKS, (None,) + LEVELS))
    # one generator seed per cell, so that only the added noise differs
    todo = [(set_seed, keys.index((pattern, f, bits, link, None)), f, bits, pattern[0], 2,
             link, None, 0.0, {(1, j) for j in pattern[1]}, level, s_cap, q_drop)
            for pattern, f, bits, link, level in keys]
    results = dict(zip(keys, frame_run(todo, jobs)))
    total = {rule: 0 for rule in RULES}
    for pattern in PATTERNS:
        k, noisy, later = pattern
        print(f"\nexcess wrong decisions of the clean symbols {later} after noisy symbols "
              f"{noisy} (K {k}) by SNR of the noisy symbols in dB ("
              + " / ".join(RULES) + ")")
        print(f"{'N':>5} {'D':>3} {'a':>2} {'bits':>4} "
              + "".join(f" {lv:>20}" for lv in LEVELS))
        for f, bits in itertools.product(FRAMES, BITS):
            cells = []
            for level in LEVELS:
                count = {rule: 0 for rule in RULES}
                for link in LINKS:
                    clean = results[(pattern, f, bits, link, None)]
                    hit = results[(pattern, f, bits, link, level)]
                    for rule in RULES:
                        count[rule] += max(0, sum(hit[rule][(1, j)][0] - clean[rule][(1, j)][0]
                                                  for j in later))
                for rule in RULES:
                    total[rule] += count[rule]
                cells.append("/".join(str(count[rule]) for rule in RULES))
            print(f"{f[0]:>5} {f[2]:>3} {f[3]:>2} {bits:>4} "
                  + "".join(f" {c:>20}" for c in cells))
    return total


def no_loss(set_seed, jobs, s_cap, q_drop):
    """Clean frames: wrong decisions of each rule and symbols left uncommitted.

    The low-SNR frames hold QPSK at 0 and 5 dB and 16-QAM at 10 dB, where the
    usable gate refuses many symbols.
    """
    cases = []
    for f, bits, link, snr in itertools.product(FRAMES, BITS, LINKS, (None, 30.0, 20.0)):
        cases.append((f, bits, 3, link, snr, 0.0))
    for f, (bits, snr), link in itertools.product(FRAMES, ((2, 0.0), (2, 5.0), (4, 10.0)),
                                                  LINKS):
        cases.append((f, bits, 6, link, snr, 0.0))
    for f, link in itertools.product(FRAMES[:3], LINKS):
        cases.append((f, 4, 5, link, None if link == "flat" else 30.0, 400e-6))
    todo = [(set_seed, i, f, bits, 6, frames, link, snr, drift, set(), None, s_cap, q_drop)
            for i, (f, bits, frames, link, snr, drift) in enumerate(cases)]
    results = frame_run(todo, jobs)
    print("\nclean frames from frame 1 (400 ppm from frame 2): wrong decisions ("
          + " / ".join(RULES) + "), symbols left uncommitted by hold and by usable")
    worse = {rule: 0 for rule in RULES}
    for (f, bits, frames, link, snr, drift), res in zip(cases, results):
        first = 2 if drift else 1
        judged = [key for key in res["release"] if key[0] >= first]
        wrong = {rule: sum(res[rule][key][0] for key in judged) for rule in RULES}
        dropped = {rule: sum(1 for key in judged if not res[rule][key][2][0])
                   for rule in ("hold", "usable")}
        for rule in RULES:
            worse[rule] += max(0, wrong[rule] - wrong["release"])
        label = "noiseless" if snr is None else f"{snr:.0f} dB"
        if drift:
            label += f" {drift * 1e6:.0f} ppm"
        print(f"  N {f[0]:>4} D {f[2]:>2} a {f[3]} {bits:>2} bits {link:<8} {label:<16} "
              + " / ".join(f"{wrong[rule]:>6}" for rule in RULES)
              + f"   {dropped['hold']:>3} / {dropped['usable']:>3} of {len(judged)}")
    return worse


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--short", action="store_true", help=f"{TRIALS_SHORT} symbols per cell")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    trials = TRIALS_SHORT if args.short else TRIALS

    # Q_DROP on the calibration set, with the cap out of reach
    print(f"criterion: at most {P_MISS} of the clean symbols of a cell not committed, "
          f"{trials} per cell")
    cal = float_run(CAL_SET, trials, ch.S_SAT, args.jobs)
    q_drop = 0
    while any(m > P_MISS * size for m, size in (misses(r, q_drop) for r in cal.values())):
        q_drop += Q_STEP
    worst = max(cal.items(), key=lambda item: misses(item[1], q_drop - Q_STEP)[0])
    print(f"Q_DROP = {q_drop} ({db(q_drop):.2f} dB), tightest cell (N, D, a, dB, channel, v) "
          f"{worst[0]}")

    # S_CAP from the noiseless calibration frames
    (low, f, bits, link), _ = noiseless_floor(CAL_SET, args.jobs, ch.S_SAT, q_drop)
    level = ((low - CAP_MARGIN) // Q_STEP) * Q_STEP
    s_cap = level + q_drop
    print(f"lowest pilot S/N of a clean noiseless symbol {low} ({db(low):.1f} dB) at N {f[0]} "
          f"D {f[2]} a {f[3]}, {bits} bits, {link}")
    print(f"S_CAP = {s_cap} ({db(s_cap):.1f} dB), commit level of a noiseless frame {level} "
          f"({db(level):.1f} dB)")

    # check set
    check = float_run(CHECK_SET, trials, s_cap, args.jobs)
    top = max(check.items(), key=lambda item: misses(item[1], q_drop)[0])
    count, size = misses(top[1], q_drop)
    print(f"check set: at most {count} of {size} clean symbols of a cell not committed, "
          f"cell {top[0]}")
    (low, f, bits, link), _ = noiseless_floor(CHECK_SET, args.jobs, s_cap, q_drop)
    print(f"check set: lowest pilot S/N of a clean noiseless symbol {low} ({db(low):.1f} dB) "
          f"at N {f[0]} D {f[2]} a {f[3]}, {bits} bits, {link}")
    total = protection(CHECK_SET, args.jobs, s_cap, q_drop)
    print("check set: excess wrong decisions of later clean symbols, "
          + ", ".join(f"{rule} {count}" for rule, count in total.items()))
    worse = no_loss(CHECK_SET, args.jobs, s_cap, q_drop)
    print("check set: clean-frame wrong decisions above release, "
          + ", ".join(f"{rule} {count}" for rule, count in worse.items()))


if __name__ == "__main__":
    main()
