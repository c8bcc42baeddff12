#!/usr/bin/env python3
# =============================================================================
# seed_spec_check.py : estimator rate seeds against the specification
# =============================================================================

"""Rate seeds of the estimator model against the seed rules of the specification."""

import argparse
import functools
import math
import multiprocessing
import pathlib
import re
import sys
import time

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from vzmodel import chest  # noqa: E402

SPEC = ROOT / "doc" / "spec" / "chest.rst"

# -----------------------------------------------------------------------------
# Fixed arithmetic
# -----------------------------------------------------------------------------
FLAG_ABORT = 2
FLAG_LOCK_FIRST = 5
FLAG_TRAIN = 6
TURN = 1 << 32

CORDIC_IN = 24
CORDIC_ANGLE = 24
CORDIC_STAGES = 22
CORDIC_GUARD = 3
CORDIC_GAIN_L2 = 737
NORM_BITS = 21

SEED_TERM_BITS = 20
PHASE_TERM_BITS = 18
LAMBDA_BITS = 20

BUILDS = {"large": (4, 12), "small": (2, 11)}

# generator seed of the random cases, used by no test or study
CASE_SEED = 9150


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def sat_array(value, bits):
    top = (1 << (bits - 1)) - 1
    return np.clip(value, -top - 1, top)


# -----------------------------------------------------------------------------
# Constants of Seed Calibration
# -----------------------------------------------------------------------------
def spec_constants(path=SPEC):
    """Calibrated values and E(N) as the tables of Seed Calibration give them."""
    text = path.read_text(encoding="utf-8")
    section = text.split("\nSeed Calibration\n", 1)
    if len(section) != 2:
        raise SystemExit(f"{path}: no section Seed Calibration")
    section = section[1].split("\nNoise, Weights and SNR\n", 1)[0]
    values = {}
    for name in ("S_SAT", "S_FLOOR", "Q_SIG", "Q_ABS", "S_FLOOR_P", "Q_SIG_P", "Q_ABS_P"):
        hit = re.search(rf"^{name}\s+([\d,]+)\s", section, re.M)
        if hit is None:
            raise SystemExit(f"{path}: no value of {name} in Seed Calibration")
        values[name] = int(hit.group(1).replace(",", ""))
    hit = re.search(r"^x_max\s+([\d.]+) rad\s*$", section, re.M)
    if hit is None:
        raise SystemExit(f"{path}: no value of x_max in Seed Calibration")
    values["x_max"] = float(hit.group(1))

    table = section.split("The table lists E(N)", 1)
    if len(table) != 2:
        raise SystemExit(f"{path}: no table of E(N)")
    limits = {}
    for hit in re.finditer(r"^([\d,]+)\s+([\d,]+)\s*$", table[1].split("\n\n", 3)[1], re.M):
        limits[int(hit.group(1).replace(",", ""))] = int(hit.group(2).replace(",", ""))
    if sorted(limits) != [256, 512, 1024, 2048, 4096]:
        raise SystemExit(f"{path}: E(N) table holds {sorted(limits)}")
    values["E"] = limits
    return values


def limit_by_formula(x_max, n):
    """E(N) = floor(x_max·2^32/(2π·Ku)) of Common-Phase Rate Seed."""
    return math.floor(x_max * TURN / (2 * math.pi * (13 * n // 32)))


# -----------------------------------------------------------------------------
# Reference sequence, logarithm, tables
# -----------------------------------------------------------------------------
@functools.lru_cache(maxsize=None)
def reference(n):
    state = 0x7FF
    values = []
    for _ in range(n):
        bit = ((state >> 10) ^ (state >> 8)) & 1
        values.append(1 - 2 * bit)
        state = ((state << 1) | bit) & 0x7FF
    return np.array(values, dtype=np.int64)


LOG_TABLE = [round(1024 * math.log2(1 + (i + 0.5) / 64)) for i in range(64)]
SINE_TABLE = np.array([round(65536 * math.sin(2 * math.pi * i / 1024)) for i in range(257)],
                      dtype=np.int64)


def l2(x):
    x = int(x)
    if x <= 0:
        return 0
    lead = x.bit_length() - 1
    return 1024 * lead + LOG_TABLE[(x << 6 >> lead) & 63]


def sine(phase):
    quadrant, index = (phase >> 8) & 3, phase & 255
    value = np.where(quadrant % 2 == 0, SINE_TABLE[index], SINE_TABLE[256 - index])
    return np.where(quadrant >= 2, -value, value)


def cosine(phase):
    return sine((phase + 256) & 1023)


# -----------------------------------------------------------------------------
# CORDIC in vectoring mode
# -----------------------------------------------------------------------------
ANGLE_ACC = CORDIC_ANGLE + CORDIC_GUARD
ATAN = [(round(math.atan(2.0 ** -i) / math.pi * 2 ** 31) + (1 << (31 - ANGLE_ACC)))
        >> (32 - ANGLE_ACC) for i in range(CORDIC_STAGES)]


def cordic(x, y):
    width = CORDIC_IN + 2 + CORDIC_GUARD
    x <<= CORDIC_GUARD
    y <<= CORDIC_GUARD
    z = 0
    if x < 0:
        x, y, z = -x, -y, 1 << (ANGLE_ACC - 1)
    for i in range(CORDIC_STAGES):
        if y < 0:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        x, y = wrap(x, width), wrap(y, width)
        z = wrap(z, ANGLE_ACC)
    half = 1 << (CORDIC_GUARD - 1)
    return sat((x + half) >> CORDIC_GUARD, CORDIC_IN), wrap((z + half) >> CORDIC_GUARD, CORDIC_ANGLE)


def bit_length(value, reading="signed"):
    # The text does not define the bit length of a negative part. The two's
    # complement length without the sign is taken, because with arithmetic
    # shifts only that length keeps both parts within 22 bits.
    if reading == "signed" and value < 0:
        return (~value).bit_length()
    return abs(value).bit_length()


def normalized_angle(re_part, im_part, reading="signed"):
    """CORDIC magnitude, angle and normalization shift of a sum."""
    shift = max(0, max(bit_length(re_part, reading), bit_length(im_part, reading)) - NORM_BITS)
    x, y = re_part >> shift, im_part >> shift
    if x == 0 and y == 0:
        return 0, 0, shift
    magnitude, angle = cordic(x, y)
    return magnitude, angle, shift


# -----------------------------------------------------------------------------
# Seed arithmetic
# -----------------------------------------------------------------------------
def lag_exponents(log2n, log2g, log2d, log2_nmax):
    """q of the trackers' lag and the seed exponent f'."""
    q = log2n - log2g - 5
    return q, min(q + 2 - log2d, log2_nmax - 6) - q


def seed(constants, cfg, points, stored, preamble, dr, db, u, a_sum, e_sum, antennas):
    """Slope and common-phase seed of a seeding preamble.

    points: grid points of the record's phase other than 0, increasing.
    stored, preamble: int64 arrays (point, antenna, 2) of the stored pilots and
    the preamble's LS values.
    """
    log2n, log2g, log2d, log2_nmax = cfg["log2n"], cfg["log2g"], cfg["log2d"], cfg["log2_nmax"]
    n = 1 << log2n

    # alignment of the stored values
    shift = 16 - db
    theta = (points * dr) & (TURN - 1)
    phase = ((theta + (1 << 21)) >> 22) & 1023
    c, s = cosine(phase)[:, None], sine(phase)[:, None]
    wi, wq = stored[:, :, 0], stored[:, :, 1]
    hi = sat_array((wi * c - wq * s + (1 << (shift - 1))) >> shift, 16)
    hq = sat_array((wi * s + wq * c + (1 << (shift - 1))) >> shift, 16)

    # pilot products, weighted
    li, lq = preamble[:, :, 0], preamble[:, :, 1]
    weight = np.array(u, dtype=np.int64)[None, :]
    zr = ((li * hi + lq * hq) >> weight).sum(axis=1)
    zi = ((lq * hi - li * hq) >> weight).sum(axis=1)
    tr = sat_array((zr + (1 << 15)) >> 16, 18)
    ti = sat_array((zi + (1 << 15)) >> 16, 18)

    # slope sum at the seed lag
    q, extra = lag_exponents(log2n, log2g, log2d, log2_nmax)
    lag = (3 << log2g) << (q + extra)
    index = {int(g): i for i, g in enumerate(points)}
    pairs = [(i, index[int(g) - lag]) for i, g in enumerate(points) if int(g) - lag in index]
    upper = np.array([p[0] for p in pairs], dtype=np.int64)
    lower = np.array([p[1] for p in pairs], dtype=np.int64)
    ar, ai, br, bi = tr[upper], ti[upper], tr[lower], ti[lower]
    sd_re = int((ar * br + ai * bi).sum())
    sd_im = int((ai * br - ar * bi).sum())
    power = int((ar * ar + ai * ai + br * br + bi * bi).sum())
    magnitude, alpha, norm = normalized_angle(sd_re, sd_im)
    e_lag = (alpha * 21846) >> (log2n + 3)
    e = e_lag >> extra
    rate = e >> log2d

    # preamble S/N
    snr = None
    if a_sum > e_sum:
        snr = constants["S_SAT"] if e_sum == 0 else l2(a_sum - e_sum) - l2(e_sum)

    out = dict(lag=lag, pairs=len(pairs), sd=(sd_re, sd_im), power=power, alpha=alpha,
               sd_magnitude=magnitude, sd_shift=norm, e=e, rate=rate, snr=snr,
               extra=extra, shifts=list(u))
    bound = 1 << min(22, 32 - log2n)
    out["plausible"] = -bound < rate < bound

    # slope gate
    out["gate"] = False
    if snr is not None:
        out["floor"] = snr >= constants["S_FLOOR"]
        out["phase_floor"] = snr >= constants["S_FLOOR_P"]
        if magnitude > 0:
            sd_log = l2(magnitude) + 1024 * norm - CORDIC_GAIN_L2
            pair_term = wrap(2 * sd_log - 2 * l2(power) + 2048, SEED_TERM_BITS)
            base = l2(len(pairs)) + l2(antennas) + snr + pair_term
            significance = wrap(2 * l2(abs(alpha)) + base, SEED_TERM_BITS)
            precision = wrap(base + 2048 * (log2d + extra), SEED_TERM_BITS)
            out.update(pair_term=pair_term, significance=significance, precision=precision,
                       significant=significance >= constants["Q_SIG"],
                       precise=precision >= constants["Q_ABS"])
            out["gate"] = out["floor"] and (out["significant"] or out["precise"])
    out["kept"] = out["gate"] and out["plausible"]

    # common-phase seed
    z0_re, z0_im = int(zr.sum()), int(zi.sum())
    z1_re, z1_im = int((points * tr).sum()), int((points * ti).sum())
    limit = constants["E"][n]
    out["in_range"] = -limit <= e <= limit
    out["points"] = len(points)
    out["phase_gate"] = False
    if out["in_range"]:
        coefficient = (e * 51472) >> 16
        u_re = (z0_re << 13) + coefficient * z1_im
        u_im = (z0_im << 13) - coefficient * z1_re
        _, beta, _ = normalized_angle(u_re, u_im)
        out.update(u=(u_re, u_im), beta=beta, phase=wrap((beta << 8) >> log2d, 32))
        if snr is not None:
            base = l2(len(points)) + l2(antennas) + snr
            significance = wrap(2 * l2(abs(beta)) + base, PHASE_TERM_BITS)
            precision = wrap(base + 2048 * log2d, PHASE_TERM_BITS)
            out.update(phase_significance=significance, phase_precision=precision,
                       phase_gate=(significance >= constants["Q_SIG_P"]
                                   or precision >= constants["Q_ABS_P"]))
    out["phase_kept"] = (snr is not None and out["phase_floor"] and out["plausible"]
                         and out["in_range"] and out["phase_gate"])
    return out


# -----------------------------------------------------------------------------
# Record, noise and weight shifts
# -----------------------------------------------------------------------------
class SpecUnit:
    """The state that a seed reads, kept as the text describes it."""

    def __init__(self, constants, num_ant, log2_nmax, enables, noise_floor):
        self.constants = constants
        self.num_ant = num_ant
        self.log2_nmax = log2_nmax
        self.enabled = [bool(enables >> a & 1) for a in range(num_ant)]
        self.noise_floor = l2(noise_floor)
        self.noise = [0] * num_ant
        self.measured = False
        self.usable = [True] * num_ant
        self.bexp = 0
        self.record = None
        self.stored = None

    def shifts(self):
        if not self.measured or not any(self.enabled):
            return [0] * self.num_ant
        level = [max(v, self.noise_floor) for v in self.noise]
        marked = [on and ok for on, ok in zip(self.enabled, self.usable)]
        if not any(marked):
            marked = list(self.enabled)
        low = min(v for v, on in zip(level, marked) if on)
        # an enabled antenna below the S/N mark takes the largest shift; a
        # disabled antenna carries zero, so its shift only has to be legal
        return [15 if on and not ok else max(0, min(15, (v - low) >> 10))
                for v, on, ok in zip(level, self.enabled, marked)]

    def symbol(self, desc, received):
        log2n = 8 + desc["n_code"]
        n = 1 << log2n
        ku = 13 * n // 32
        log2g = 1 + desc["d_code"]
        spacing = 1 << log2g
        bexp = wrap(desc["bexp"], 6)
        self.noise = [wrap(v + 2048 * (self.bexp - bexp), LAMBDA_BITS) for v in self.noise]
        self.bexp = bexp
        u = self.shifts()
        flags = desc["flags"]
        abort = bool(flags >> FLAG_ABORT & 1)
        preamble = desc["sym"] == 0
        train = bool(flags >> FLAG_TRAIN & 1) and not preamble
        seq = desc["seq"] & 0xFFFF
        move = (desc["move"] << (32 - log2n)) % TURN
        ls = sat_array(reference(n)[:, None, None] * received.astype(np.int64), 16)

        def at(k):
            return ls[np.asarray(k) + n // 2]

        # record of a tracking-only symbol
        if train and not abort:
            j = desc["sym"]
            stagger = (j - 1) % 3
            distance = desc["k"] + 1 - j
            grid = np.arange(-(ku // spacing), ku // spacing + 1, dtype=np.int64)
            points = grid[(grid % 3 == stagger) & (grid != 0)] * spacing
            self.stored = at(points)
            self.record = dict(valid=distance in (1, 2, 4), distance=distance, points=points,
                               n=desc["n_code"], l=desc["l_code"], d=desc["d_code"],
                               bexp=bexp, moves=0, target=(seq + distance) & 0xFFFF,
                               expect=(seq + 1) & 0xFFFF)
            return None

        if not preamble:
            if self.record is not None:
                record = self.record
                record["valid"] = record["valid"] and seq == record["expect"]
                record["expect"] = (record["expect"] + 1) & 0xFFFF
                record["moves"] = (record["moves"] + move) % TURN
            return None
        if abort:
            self.record = None
            return None

        # preamble sums
        k = np.arange(-n // 2, n // 2)
        used = (np.abs(k) >= 1) & (np.abs(k) <= ku)
        power = (ls * ls).sum(axis=2)
        even = power[used & (k % 2 == 0)].sum(axis=0)
        odd = power[used & (k % 2 != 0)].sum(axis=0)

        result = None
        record = self.record
        if (record is not None and record["valid"] and seq == record["expect"]
                and seq == record["target"] and desc["n_code"] == record["n"]
                and desc["l_code"] == record["l"] and desc["d_code"] == record["d"]):
            live = [a for a in range(self.num_ant) if self.enabled[a]]
            a_sum = sum(int(even[a]) >> u[a] for a in live)
            e_sum = sum(int(odd[a]) >> u[a] for a in live)
            points = record["points"]
            cfg = dict(log2n=log2n, log2g=log2g, log2d=record["distance"].bit_length() - 1,
                       log2_nmax=self.log2_nmax)
            result = seed(self.constants, cfg, points, self.stored, at(points),
                          (record["moves"] + move) % TURN, max(-15, min(0, record["bexp"] - bexp)),
                          u, a_sum, e_sum, len(live))
        self.record = None

        # noise of the preamble
        count = int((used & (k % 2 == 0)).sum())
        self.noise = [wrap(l2(int(odd[a])) - l2(count), LAMBDA_BITS) for a in range(self.num_ant)]
        self.usable = [l2(int(even[a])) - l2(count) - max(self.noise[a], self.noise_floor) >= 1024
                       for a in range(self.num_ant)]
        self.measured = True
        return result


# -----------------------------------------------------------------------------
# Random cases
# -----------------------------------------------------------------------------
VARIANTS = ("seeds", "gap", "late", "prefix", "aborted")


def draw_case(rng, build):
    """A symbol stream that ends in a preamble after a tracking-only symbol."""
    num_ant, log2_nmax = BUILDS[build]
    log2n = int(rng.integers(8, log2_nmax + 1))
    n = 1 << log2n
    d_code = int(rng.integers(0, 3))
    distance = int(rng.choice([1, 2, 4, 3], p=[0.32, 0.32, 0.32, 0.04]))
    k = int(rng.integers(distance, 9))
    prefixes = [p for p in (n // 32, n // 8, n // 4) if p >= 8]
    prefix = int(rng.choice(prefixes))
    antennas = int(rng.integers(1, num_ant + 1))
    enables = 0
    for a in rng.permutation(num_ant)[:antennas]:
        enables |= 1 << int(a)
    kind = str(rng.choice(["noisy", "noiseless", "noise alone", "loud"],
                          p=[0.77, 0.1, 0.06, 0.07]))
    snr = float(rng.uniform(0, 40))
    top = 0.5e6 / (n + prefix)
    ppm = float(rng.choice([rng.uniform(-400, 400), rng.choice([-400.0, 400.0]),
                            rng.choice([-1.0, 1.0]) * rng.uniform(0.9, 1.0) * min(400.0, top),
                            rng.uniform(-5, 5), 0.0], p=[0.55, 0.1, 0.1, 0.15, 0.1]))
    ppm = float(np.clip(ppm, -top, top))
    drift = ppm * 1e-6 * (n + prefix)
    step = float(rng.uniform(-0.2, 0.2))
    warm = bool(rng.integers(0, 2))
    variant = str(rng.choice(VARIANTS, p=[0.92, 0.02, 0.02, 0.02, 0.02]))
    if variant == "prefix" and len(prefixes) == 1:
        variant = "seeds"
    level = 30000.0 if kind == "loud" else float(2 ** rng.uniform(9, 14))
    floor = int(rng.choice([16, 0, int(2 ** rng.uniform(0, 16))]))
    spread = int(rng.choice([8, 16]))
    taps = int(rng.integers(1, 5))
    delays = np.sort(rng.uniform(0, spread, taps))
    gains = (rng.standard_normal((num_ant, taps)) + 1j * rng.standard_normal((num_ant, taps)))
    gains /= np.sqrt((np.abs(gains) ** 2).sum(axis=1, keepdims=True))
    tilt = 10 ** (rng.uniform(-20, 0, num_ant) / 20) if rng.integers(0, 3) == 0 else np.ones(num_ant)
    louder = 10 ** (rng.uniform(0, 20, num_ant) / 20) if rng.integers(0, 3) == 0 else np.ones(num_ant)
    draw = dict(build=build, n=n, d_code=d_code, distance=distance, k=k, prefix=prefix,
                antennas=antennas, enables=enables, kind=kind, snr=snr, ppm=ppm, step=step,
                warm=warm, variant=variant, level=level, floor=floor, taps=taps)

    ku = 13 * n // 32
    sc = np.arange(-n // 2, n // 2)
    used = (np.abs(sc) >= 1) & (np.abs(sc) <= ku)
    sign = reference(n)
    dsp = 3 << (1 + d_code)

    def spectrum(time, preamble, stagger, bexp, total_move):
        delay = 2.0 + drift * time - total_move
        turn = np.exp(-2j * np.pi * np.outer(delays + delay, sc) / n)
        channel = (gains[:, :, None] * turn[None, :, :]).sum(axis=1)
        channel *= tilt[:, None] * np.exp(1j * (0.7 + step * time))
        if preamble:
            symbols = np.where(used & (sc % 2 == 0), sign, 0)
        else:
            pilots = used & (np.mod(sc - stagger * dsp // 3, dsp) == 0)
            data = (rng.choice([-1, 1], n) + 1j * rng.choice([-1, 1], n)) / np.sqrt(2)
            symbols = np.where(pilots, sign, np.where(used, data, 0))
        value = channel * symbols[None, :] * level * 2.0 ** -bexp
        if kind == "noise alone":
            value *= 0
        if kind in ("noisy", "noise alone", "loud"):
            sigma = level * 2.0 ** -bexp * 10 ** (-snr / 20) / np.sqrt(2) * louder[:, None]
            value += sigma * (rng.standard_normal(value.shape)
                              + 1j * rng.standard_normal(value.shape))
            # drift within the symbol, as interference on the empty subcarriers
            if preamble:
                spill = level * 2.0 ** -bexp * np.pi * np.abs(sc) * abs(ppm) * 1e-6 / 2
                value += np.where(used & (sc % 2 != 0), 1, 0)[None, :] * spill * (
                    rng.standard_normal(value.shape) + 1j * rng.standard_normal(value.shape)) / 2
        value = np.where(used[None, :], value, 0)
        for a in range(num_ant):
            if not enables >> a & 1:
                value[a] = 0
        out = np.zeros((n, num_ant, 2), dtype=np.int64)
        out[:, :, 0] = np.clip(np.round(value.real.T), -32768, 32767)
        out[:, :, 1] = np.clip(np.round(value.imag.T), -32768, 32767)
        return out

    def descriptor(seq, sym, move, flags, bexp, code=prefix // 8):
        return dict(seq=seq & 0xFFFF, sym=sym, n_code=log2n - 8, l_code=code,
                    d_code=d_code, move=move, bexp=bexp & 63, flags=flags, k=k)

    stream = []
    seq = int(rng.integers(0, 1 << 16))
    total = 0
    if warm:
        bexp = int(rng.integers(-4, 5))
        stream.append((descriptor(seq, 0, 0, 0, bexp), spectrum(-k - 1, True, 0, bexp, 0)))
        seq += 1
    j = k + 1 - distance
    bexp = int(rng.integers(-4, 5))
    stream.append((descriptor(seq, j, 0, 1 << FLAG_TRAIN | 1 << FLAG_LOCK_FIRST, bexp),
                   spectrum(0, False, (j - 1) % 3, bexp, 0)))
    gap = int(rng.integers(1, distance + 1)) if variant == "gap" else 0
    for time in range(1, distance):
        seq += 1 + (time == gap)
        move = int(rng.choice([0, 0, 1, -1, 2, -2, int(rng.integers(-40, 41))]))
        total += move
        bexp = int(rng.integers(-4, 5))
        flags = 1 << FLAG_TRAIN | 1 << FLAG_ABORT
        if not warm and rng.integers(0, 2):
            flags = int(rng.choice([0, 1 << FLAG_ABORT]))
        stream.append((descriptor(seq, j + time, move, flags, bexp),
                       spectrum(time, False, (j + time - 1) % 3, bexp, total)))
    seq += 1 + (gap == distance or variant == "late")
    move = int(rng.choice([0, 1, -1, int(rng.integers(-40, 41))]))
    total += move
    bexp = int(rng.integers(-4, 5))
    flags = 1 << FLAG_ABORT if variant == "aborted" else 0
    code = prefix // 8
    if variant == "prefix":
        code = int(rng.choice([p for p in prefixes if p != prefix])) // 8
    stream.append((descriptor(seq, 0, move, flags, bexp, code),
                   spectrum(distance, True, 0, bexp, total)))
    return stream, draw


# -----------------------------------------------------------------------------
# Model run with its angle unit observed
# -----------------------------------------------------------------------------
class Observer:
    def __init__(self):
        self.calls = []
        self.active = False
        self.angle_of = chest.angle_of
        self.seed_rate = chest.Chest.seed_rate
        observer = self

        def angle_of(re_part, im_part):
            result = observer.angle_of(re_part, im_part)
            if observer.active:
                observer.calls.append(((int(re_part), int(im_part)), result))
            return result

        def seed_rate(unit, *args, **kwargs):
            observer.calls = []
            observer.active = True
            try:
                return observer.seed_rate(unit, *args, **kwargs)
            finally:
                observer.active = False

        chest.angle_of = angle_of
        chest.Chest.seed_rate = seed_rate

    def close(self):
        chest.angle_of = self.angle_of
        chest.Chest.seed_rate = self.seed_rate


def run_model(stream, draw, observer):
    num_ant, log2_nmax = BUILDS[draw["build"]]
    unit = chest.Chest(num_ant, log2_nmax)
    out = None
    for desc, received in stream:
        observer.calls = []
        out = unit.symbol(desc, received, draw["enables"], 1, draw["floor"])
    if "seed_rate" not in out:
        return None
    if len(observer.calls) != 2:
        raise RuntimeError(f"the model's seed made {len(observer.calls)} angle calls, not 2")
    (sd, sd_result), (u, _) = observer.calls
    return dict(out, sd=sd, sd_result=tuple(int(v) for v in sd_result), u=u)


def run_spec(stream, draw, constants):
    num_ant, log2_nmax = BUILDS[draw["build"]]
    unit = SpecUnit(constants, num_ant, log2_nmax, draw["enables"], draw["floor"])
    result = None
    for desc, received in stream:
        result = unit.symbol(desc, received)
    return result


# -----------------------------------------------------------------------------
# Field comparison
# -----------------------------------------------------------------------------
# Fields are compared where the text defines them. Gate terms need s (ΣA > ΣE)
# and the slope terms also a nonzero Sd. U, β and the common-phase terms are
# left out when e lies beyond ±E(N), where the text lets them wrap.
ALWAYS = (("seed_lag", "lag"), ("seed_pairs", "pairs"), ("sd", "sd"), ("seed_power", "power"),
          ("seed_angle", "alpha"), ("seed_e", "e"), ("seed_rate", "rate"),
          ("seed_plausible", "plausible"), ("seed_gate", "gate"), ("seed_kept", "kept"),
          ("seed_points", "points"), ("seed_in_range", "in_range"),
          ("seed_phase_kept", "phase_kept"))
WITH_SNR = (("seed_snr", "snr"), ("seed_floor", "floor"), ("seed_phase_floor", "phase_floor"))
WITH_SD = (("seed_pair_term", "pair_term"), ("seed_significance", "significance"),
           ("seed_precision", "precision"), ("seed_significant", "significant"),
           ("seed_precise", "precise"))
IN_RANGE = (("u", "u"), ("seed_beta", "beta"), ("seed_phase", "phase"))
IN_RANGE_WITH_SNR = (("seed_phase_significance", "phase_significance"),
                     ("seed_phase_precision", "phase_precision"),
                     ("seed_phase_gate", "phase_gate"))


def plain(value):
    if isinstance(value, (bool, np.bool_)):
        return bool(value)
    if isinstance(value, (np.integer,)):
        return int(value)
    if isinstance(value, tuple):
        return tuple(plain(v) for v in value)
    return value


def compare(model, spec):
    """Fields that differ, as (field, model value, value by the text)."""
    fields = list(ALWAYS)
    if spec["snr"] is not None:
        fields += WITH_SNR
        if spec["sd_magnitude"] > 0:
            fields += WITH_SD
    if spec["in_range"]:
        fields += IN_RANGE
        if spec["snr"] is not None:
            fields += IN_RANGE_WITH_SNR
    diffs = []
    for mine, theirs in fields:
        value = plain(model.get(mine))
        if value != spec[theirs]:
            diffs.append((mine, value, spec[theirs]))
    magnitude, _, shift = model["sd_result"]
    if (magnitude, shift) != (spec["sd_magnitude"], spec["sd_shift"]):
        diffs.append(("Sd magnitude and shift", (magnitude, shift),
                      (spec["sd_magnitude"], spec["sd_shift"])))
    return diffs


def capped(draw):
    """True where the lag buffer holds the seed lag below 3N/(8d)."""
    log2n = draw["n"].bit_length() - 1
    log2d = draw["distance"].bit_length() - 1
    _, extra = lag_exponents(log2n, 1 + draw["d_code"], log2d, BUILDS[draw["build"]][1])
    return extra < 2 - log2d


def reach(draw, spec, constants):
    """Kinds of seeding preamble that the run must contain."""
    top = 0.5e6 / (draw["n"] + draw["prefix"])
    return {
        "d 1": draw["distance"] == 1, "d 2": draw["distance"] == 2, "d 4": draw["distance"] == 4,
        **{f"{a} antennas": draw["antennas"] == a for a in (1, 2, 3, 4)},
        "capped lag": capped(draw), "capped lag, seed taken": capped(draw) and spec["kept"],
        "noise alone": draw["kind"] == "noise alone", "noiseless": draw["kind"] == "noiseless",
        "400 ppm": abs(draw["ppm"]) == 400.0,
        "top tenth of the range": abs(draw["ppm"]) >= 0.9 * min(400.0, top),
        "ΣA ≤ ΣE": spec["snr"] is None, "S_SAT": spec["snr"] == constants["S_SAT"],
        "zero Sd": spec["sd"] == (0, 0), "weight shifts": any(spec["shifts"]),
        "significant only": bool(spec.get("significant") and not spec.get("precise")),
        "precise only": bool(spec.get("precise") and not spec.get("significant")),
        "slope seed taken": spec["kept"], "slope seed dropped": not spec["kept"],
        "common-phase seed taken": spec["phase_kept"],
        "common-phase floor only fails": bool(
            spec["snr"] is not None and spec["floor"] and not spec["phase_floor"]
            and spec["in_range"] and spec["phase_gate"]),
        "bound fails": not spec["plausible"], "e beyond E(N)": not spec["in_range"],
    }


def run_chunk(task):
    """Cases number from start to stop, in a process of their own."""
    start, stop, case_seed, constants = task
    observer = Observer()
    rows = []
    try:
        for number in range(start, stop):
            rng = np.random.default_rng([case_seed, number])
            stream, draw = draw_case(rng, ("large", "small")[number % 2])
            try:
                model = run_model(stream, draw, observer)
            except Exception as error:  # noqa: BLE001
                rows.append((number, draw, [("model run", repr(error), "a seed or none")], None))
                continue
            spec = run_spec(stream, draw, constants)
            if (model is None) != (spec is None):
                diffs = [("seeds", model is not None, spec is not None)]
            elif model is None:
                diffs = []
            else:
                diffs = compare(model, spec)
            rows.append((number, draw, diffs, None if spec is None else reach(draw, spec, constants)))
    finally:
        observer.close()
    return rows


# -----------------------------------------------------------------------------
# Angle unit on its edges
# -----------------------------------------------------------------------------
def angle_edges(rng, count, reading):
    """The model's normalization and CORDIC against the text on edge vectors."""
    vectors = [(0, 0), (1, 0), (-1, 0), (0, 1), (0, -1), (-1, -1)]
    for bits in (20, 21, 22, 30, 47):
        top = 1 << bits
        vectors += [(-top, 0), (0, -top), (-top, -top), (top - 1, -top), (-top, 5),
                    (top, 0), (-top + 1, 0), (-top, top - 1)]
    for _ in range(count):
        bits = int(rng.integers(1, 56))
        vectors.append((int(rng.integers(-(1 << bits), 1 << bits)),
                        int(rng.integers(-(1 << bits), 1 << bits))))
    diffs = []
    for x, y in vectors:
        theirs = tuple(int(v) for v in chest.angle_of(x, y))
        mine = normalized_angle(x, y, reading)
        if theirs != mine:
            diffs.append(((x, y), theirs, mine))
    return len(vectors), diffs


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def describe(draw):
    level = {"noisy": f"{draw['snr']:.1f} dB", "loud": f"{draw['snr']:.1f} dB near full scale",
             "noiseless": "noiseless", "noise alone": "noise alone"}[draw["kind"]]
    return (f"{draw['build']} N {draw['n']} D {3 << (1 + draw['d_code'])} d {draw['distance']} "
            f"K {draw['k']} L {draw['prefix']} enables {draw['enables']:#x} {level} "
            f"{draw['ppm']:+.1f} ppm, {draw['step']:+.3f} rad per symbol, "
            f"{'after a preamble' if draw['warm'] else 'from reset'}, floor {draw['floor']}, "
            f"{draw['variant']}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=CASE_SEED)
    parser.add_argument("--jobs", type=int, default=min(6, multiprocessing.cpu_count()))
    parser.add_argument("--show", type=int, default=3, help="cases printed per field")
    args = parser.parse_args()
    start = time.time()

    constants = spec_constants()
    print(f"constants of {SPEC.relative_to(ROOT)}: " + ", ".join(
        f"{name} {constants[name]}" for name in
        ("S_SAT", "S_FLOOR", "Q_SIG", "Q_ABS", "S_FLOOR_P", "Q_SIG_P", "Q_ABS_P", "x_max")))
    failed = False

    # E(N) table against its formula
    for n, value in sorted(constants["E"].items()):
        formula = limit_by_formula(constants["x_max"], n)
        if formula != value:
            print(f"E({n}) is {value} in the table and {formula} by its formula")
            failed = True

    # angle unit
    vectors, angle_diffs = angle_edges(np.random.default_rng(args.seed + 1), 2000, "signed")
    _, other = angle_edges(np.random.default_rng(args.seed + 1), 2000, "magnitude")
    print(f"angle unit: {vectors} vectors, {len(angle_diffs)} differ "
          f"({len(other)} would with the bit length of the magnitude of a negative part)")
    for vector, theirs, mine in angle_diffs[:args.show]:
        print(f"  {vector}: model {theirs}, specification {mine}")
    failed |= bool(angle_diffs)

    # random cases
    step = max(1, -(-args.count // (4 * args.jobs)))
    tasks = [(first, min(first + step, args.count), args.seed, constants)
             for first in range(0, args.count, step)]
    if args.jobs > 1:
        with multiprocessing.get_context("fork").Pool(args.jobs) as pool:
            chunks = pool.map(run_chunk, tasks)
    else:
        chunks = [run_chunk(task) for task in tasks]
    rows = [row for chunk in chunks for row in chunk]

    seeds = [row for row in rows if row[3] is not None]
    coverage = {}
    for _, _, _, kinds in seeds:
        for name, hit in kinds.items():
            coverage[name] = coverage.get(name, 0) + bool(hit)
    print(f"{len(rows)} cases, {len(seeds)} seeding preambles by the text, "
          f"{len(rows) - len(seeds)} without a seed")
    print("seeding preambles by kind: " + ", ".join(
        f"{name} {hits}" for name, hits in coverage.items()))
    missing = [name for name, hits in coverage.items() if not hits]
    if missing or not seeds:
        print("not reached: " + (", ".join(missing) or "any seeding preamble"))
        failed = True

    by_field = {}
    differing = [row for row in rows if row[2]]
    for _, _, diffs, _ in differing:
        for field, _, _ in diffs:
            by_field[field] = by_field.get(field, 0) + 1
    print(f"cases that differ: {len(differing)}")
    for field, hits in sorted(by_field.items(), key=lambda item: -item[1]):
        print(f"  {field:28s} {hits}")
    shown = {}
    for number, draw, diffs, _ in differing:
        fields = [field for field, _, _ in diffs]
        if all(shown.get(field, 0) >= args.show for field in fields):
            continue
        for field in fields:
            shown[field] = shown.get(field, 0) + 1
        print(f"case {number}: {describe(draw)}")
        for field, theirs, mine in diffs:
            print(f"    {field}: model {theirs}, specification {mine}")
    failed |= bool(differing)

    print(f"{time.time() - start:.0f} s")
    print("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
