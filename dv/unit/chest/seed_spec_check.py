#!/usr/bin/env python3
# =============================================================================
# seed_spec_check.py : rate seeds of the model against the specification
# =============================================================================

"""Seeds of the estimator model against an independent reading of the specification."""

import argparse
import math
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
CORDIC_GAIN_L2 = 737
NORM_BITS = 21

# generator seed of the random cases, used by no test or study
CASE_SEED = 9150


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


# -----------------------------------------------------------------------------
# Constants of the specification text
# -----------------------------------------------------------------------------
def spec_constants(path=SPEC):
    """Gate constants and E(N) as the tables of Seed Calibration give them."""
    text = path.read_text(encoding="utf-8")
    values = {}
    for name in ("S_FLOOR", "Q_SIG", "Q_ABS", "Q_SIG_P", "Q_ABS_P", "S_SAT"):
        hit = re.search(rf"^{name}\s+([\d,]+)\s", text, re.M)
        if hit is None:
            raise SystemExit(f"{path}: no value of {name}")
        values[name] = int(hit.group(1).replace(",", ""))
    limits = {}
    table = text.split("The table lists E(N)", 1)
    if len(table) != 2:
        raise SystemExit(f"{path}: no table of E(N)")
    for hit in re.finditer(r"^([\d,]+)\s+([\d,]+)\s*$", table[1].split("\n\n", 3)[1], re.M):
        limits[int(hit.group(1).replace(",", ""))] = int(hit.group(2).replace(",", ""))
    if sorted(limits) != [256, 512, 1024, 2048, 4096]:
        raise SystemExit(f"{path}: E(N) table holds {sorted(limits)}")
    values["E"] = limits
    return values


# -----------------------------------------------------------------------------
# Reference sequence, logarithm, tables
# -----------------------------------------------------------------------------
def reference(n):
    state = 0x7FF
    values = []
    for _ in range(n):
        bit = ((state >> 10) ^ (state >> 8)) & 1
        values.append(1 - 2 * bit)
        state = ((state << 1) | bit) & 0x7FF
    return values


LOG_TABLE = [round(1024 * math.log2(1 + (i + 0.5) / 64)) for i in range(64)]
SINE_TABLE = [round(65536 * math.sin(2 * math.pi * i / 1024)) for i in range(257)]


def l2(x):
    if x <= 0:
        return 0
    lead = x.bit_length() - 1
    six = (x << 6 >> lead) & 63
    return 1024 * lead + LOG_TABLE[six]


def sine(phase):
    quadrant, index = (phase >> 8) & 3, phase & 255
    value = SINE_TABLE[index] if quadrant in (0, 2) else SINE_TABLE[256 - index]
    return -value if quadrant >= 2 else value


def cosine(phase):
    return sine((phase + 256) & 1023)


# -----------------------------------------------------------------------------
# CORDIC in vectoring mode
# -----------------------------------------------------------------------------
GUARD = 3
ANGLE_ACC = CORDIC_ANGLE + GUARD
ATAN = [(round(math.atan(2.0 ** -i) / math.pi * 2 ** 31) + (1 << (31 - ANGLE_ACC)))
        >> (32 - ANGLE_ACC) for i in range(CORDIC_STAGES)]


def cordic(x, y):
    width = CORDIC_IN + 2 + GUARD
    x <<= GUARD
    y <<= GUARD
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
    magnitude = sat((x + (1 << (GUARD - 1))) >> GUARD, CORDIC_IN)
    angle = wrap((z + (1 << (GUARD - 1))) >> GUARD, CORDIC_ANGLE)
    return magnitude, angle


# Bit length of a negative part: "signed" counts the bits of its two's
# complement without the sign (-2^21 has 21, so it passes unshifted), and
# "magnitude" those of its magnitude (-2^21 is shifted once). The
# specification can be read either way.
NORM_READING = ["signed"]


def bit_length(value):
    if NORM_READING[0] == "signed" and value < 0:
        return (~value).bit_length()
    return abs(value).bit_length()


def normalized_angle(re_part, im_part):
    """Magnitude, angle and shift of a sum normalized for the CORDIC."""
    shift = max(0, max(bit_length(re_part), bit_length(im_part)) - NORM_BITS)
    x, y = re_part >> shift, im_part >> shift
    if x == 0 and y == 0:
        return 0, 0, shift
    magnitude, angle = cordic(x, y)
    return magnitude, angle, shift


# -----------------------------------------------------------------------------
# Seed rules
# -----------------------------------------------------------------------------
class Rule:
    """Seed arithmetic of one reading.

    text follows the specification as written, at the trackers' lag. seed_lag
    takes the seed lag 3N/(8d), held to the trackers' longest lag in pilots
    at N max and D 6, e = eR >> f', the pair-power term, 20-bit gate terms
    and a zero Sd dropped. The specification does not state that rule yet,
    nor its constants, which are therefore taken from the model.
    """

    def __init__(self, name, constants):
        self.name = name
        self.lag_rule = name == "seed_lag"
        self.width = 20 if self.lag_rule else 18
        self.s_floor = constants["S_FLOOR"]
        self.q_sig = constants["Q_SIG"]
        self.q_abs = constants["Q_ABS"]
        self.q_sig_phase = constants["Q_SIG_P"]
        self.q_abs_phase = constants["Q_ABS_P"]
        self.s_sat = constants["S_SAT"]
        self.limit = constants["E"]


def model_constants():
    return dict(S_FLOOR=chest.S_FLOOR, Q_SIG=chest.Q_SIG, Q_ABS=chest.Q_ABS,
                Q_SIG_P=chest.Q_SIG_P, Q_ABS_P=chest.Q_ABS_P, S_SAT=chest.S_SAT,
                E={256 << c: v for c, v in chest.PHASE_SEED_LIMIT.items()})


def lag_exponents(log2n, log2g, log2d, log2_nmax, lag_rule):
    """q of the trackers and the extra exponent f' of the seed."""
    q = log2n - log2g - 5
    if not lag_rule:
        return q, 0
    return q, max(0, min(q + 2 - log2d, log2_nmax - 6) - q)


def seed(rule, cfg, points, stored, preamble, stored_bexp, bexp, moves, u, enabled,
         a_sum, e_sum, log2_nmax):
    """Slope and common-phase seed of a seeding preamble.

    points: grid points g of the record's phase other than 0, increasing.
    stored, preamble: {g: [(i, q) per antenna]} of the stored pilots and the
    preamble's LS values. moves: dR of the seed.
    """
    log2n, log2g, log2d = cfg["log2n"], cfg["log2g"], cfg["log2d"]
    n = 1 << log2n
    db = max(-15, min(0, stored_bexp - bexp))
    shift = 16 - db
    antennas = range(len(u))

    # pilot products
    z, rounded = {}, {}
    for g in points:
        theta = (g * moves) % TURN
        phase = ((theta + (1 << 21)) >> 22) & 1023
        c, s = cosine(phase), sine(phase)
        zr = zi = 0
        for a in antennas:
            wi, wq = stored[g][a]
            hi = sat((wi * c - wq * s + (1 << (shift - 1))) >> shift, 16)
            hq = sat((wi * s + wq * c + (1 << (shift - 1))) >> shift, 16)
            li, lq = preamble[g][a]
            zr += (li * hi + lq * hq) >> u[a]
            zi += (lq * hi - li * hq) >> u[a]
        z[g] = (zr, zi)
        rounded[g] = (sat((zr + (1 << 15)) >> 16, 18), sat((zi + (1 << 15)) >> 16, 18))

    # slope sum at the lag
    q, extra = lag_exponents(log2n, log2g, log2d, log2_nmax, rule.lag_rule)
    lag = (3 << log2g) << (q + extra)
    members = set(points)
    sd_re = sd_im = power = pairs = 0
    for g in points:
        if g - lag not in members:
            continue
        ar, ai = rounded[g]
        br, bi = rounded[g - lag]
        sd_re += ar * br + ai * bi
        sd_im += ai * br - ar * bi
        power += ar * ar + ai * ai + br * br + bi * bi
        pairs += 1
    magnitude, alpha, norm = normalized_angle(sd_re, sd_im)
    e_lag = wrap((alpha * 21846) >> (log2n + 3), 32)
    e = e_lag >> extra
    rate = e >> log2d

    # preamble S/N
    live = [a for a in antennas if enabled[a]]
    if a_sum <= e_sum:
        snr = None
    elif e_sum == 0:
        snr = rule.s_sat
    else:
        snr = l2(a_sum - e_sum) - l2(e_sum)
    floor = snr is not None and snr >= rule.s_floor

    # slope gate
    out = dict(lag=lag, pairs=pairs, sd=(sd_re, sd_im), power=power, alpha=alpha,
               sd_magnitude=magnitude, sd_shift=norm, e=e, rate=rate, snr=snr, floor=floor)
    bound = 1 << min(22, 32 - log2n)
    out["plausible"] = -bound < rate < bound
    gate = False
    if rule.lag_rule:
        out["pair_term"] = (2 * (l2(magnitude) + 1024 * norm - CORDIC_GAIN_L2)
                            - 2 * l2(power) + 2048)
    if snr is not None and not (rule.lag_rule and sd_re == 0 and sd_im == 0):
        base = l2(pairs) + l2(len(live)) + snr + out.get("pair_term", 0)
        significance = wrap(2 * l2(abs(alpha)) + base, rule.width)
        precision = wrap(base + 2048 * (log2d + extra), rule.width)
        out.update(significance=significance, precision=precision,
                   significant=significance >= rule.q_sig, precise=precision >= rule.q_abs)
        gate = floor and (out["significant"] or out["precise"])
    out["gate"] = gate
    out["kept"] = gate and out["plausible"]

    # common-phase seed
    z0_re = sum(v[0] for v in z.values())
    z0_im = sum(v[1] for v in z.values())
    z1_re = sum(g * rounded[g][0] for g in points)
    z1_im = sum(g * rounded[g][1] for g in points)
    limit = rule.limit[n]
    out["in_range"] = -limit <= e <= limit
    c = (e * 51472) >> 16
    u_re = (z0_re << 13) + c * z1_im
    u_im = (z0_im << 13) - c * z1_re
    _, beta, _ = normalized_angle(u_re, u_im)
    out.update(u=(u_re, u_im), beta=beta, phase=wrap((beta << 8) >> log2d, 32), points=len(points))
    phase_gate = False
    if snr is not None:
        base = l2(len(points)) + l2(len(live)) + snr
        significance = wrap(2 * l2(abs(beta)) + base, 18)
        precision = wrap(base + 2048 * log2d, 18)
        out.update(phase_significance=significance, phase_precision=precision)
        phase_gate = significance >= rule.q_sig_phase or precision >= rule.q_abs_phase
    out["phase_gate"] = phase_gate
    out["phase_kept"] = floor and out["plausible"] and out["in_range"] and phase_gate
    return out


# -----------------------------------------------------------------------------
# Symbol stream of the specification
# -----------------------------------------------------------------------------
class SpecUnit:
    """Record, noise and weight-shift state that a seed reads."""

    def __init__(self, num_ant, log2_nmax, enables, noise_floor):
        self.num_ant = num_ant
        self.log2_nmax = log2_nmax
        self.enabled = [bool(enables >> a & 1) for a in range(num_ant)]
        self.noise_floor = l2(noise_floor)
        self.noise = [0] * num_ant
        self.measured = False
        self.bexp = 0
        self.record = None
        self.stored = {}

    def shifts(self):
        if not self.measured or not any(self.enabled):
            return [0] * self.num_ant
        level = [max(v, self.noise_floor) for v in self.noise]
        low = min(v for v, on in zip(level, self.enabled) if on)
        # a disabled antenna below the least enabled one carries zero in any case
        return [max(0, min(15, (v - low) >> 10)) for v in level]

    def symbol(self, desc, received, rule):
        log2n = 8 + desc["n_code"]
        n = 1 << log2n
        ku = 13 * n // 32
        log2g = 1 + desc["d_code"]
        spacing = 1 << log2g
        bexp = wrap(desc["bexp"], 6)
        self.noise = [wrap(v + 2048 * (self.bexp - bexp), 20) for v in self.noise]
        self.bexp = bexp
        u = self.shifts()
        flags = desc["flags"]
        abort = bool(flags >> FLAG_ABORT & 1)
        preamble = desc["sym"] == 0
        train = bool(flags >> FLAG_TRAIN & 1) and not preamble
        seq = desc["seq"] & 0xFFFF
        move = (desc["move"] << (32 - log2n)) % TURN
        sign = reference(n)

        def ls(k, a):
            p = sign[k + n // 2]
            return (sat(p * int(received[k + n // 2, a, 0]), 16),
                    sat(p * int(received[k + n // 2, a, 1]), 16))

        # record of a tracking-only symbol
        if train and not abort:
            j = desc["sym"]
            stagger = (j - 1) % 3
            distance = (desc["k"] + 1 - j) & 0xFF
            points = [g for g in range(-(ku // spacing) * spacing, ku + 1, spacing)
                      if g != 0 and (g // spacing) % 3 == stagger]
            self.stored = {g: [ls(g, a) for a in range(self.num_ant)] for g in points}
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

        # preamble sums and the seed
        used = [k for k in range(-ku, ku + 1) if k != 0]
        result = None
        record = self.record
        if (record is not None and record["valid"] and seq == record["expect"]
                and seq == record["target"] and desc["n_code"] == record["n"]
                and desc["l_code"] == record["l"] and desc["d_code"] == record["d"]):
            a_sum = e_sum = 0
            for a in range(self.num_ant):
                if not self.enabled[a]:
                    continue
                even = sum(i * i + q * q for i, q in (ls(k, a) for k in used if k % 2 == 0))
                odd = sum(i * i + q * q for i, q in (ls(k, a) for k in used if k % 2 != 0))
                a_sum += even >> u[a]
                e_sum += odd >> u[a]
            points = record["points"]
            cfg = dict(log2n=log2n, log2g=log2g, log2d=record["distance"].bit_length() - 1)
            result = seed(rule, cfg, points, self.stored,
                          {g: [ls(g, a) for a in range(self.num_ant)] for g in points},
                          record["bexp"], bexp, (record["moves"] + move) % TURN, u,
                          self.enabled, a_sum, e_sum, self.log2_nmax)
            result["shifts"] = list(u)
        self.record = None

        # noise of the preamble
        count = sum(1 for k in used if k % 2 == 0)
        for a in range(self.num_ant):
            odd = sum(i * i + q * q for i, q in (ls(k, a) for k in used if k % 2 != 0))
            self.noise[a] = wrap(l2(odd) - l2(count), 20)
        self.measured = True
        return result


# -----------------------------------------------------------------------------
# Random cases
# -----------------------------------------------------------------------------
BUILDS = {"large": (4, 12), "small": (2, 11)}


def draw_case(rng, build):
    """A symbol stream that ends in a seeding preamble, with its draw."""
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
    kind = rng.choice(["noisy", "noiseless", "noise alone", "loud"], p=[0.8, 0.1, 0.03, 0.07])
    snr = float(rng.uniform(0, 40))
    ppm = float(rng.choice([rng.uniform(-400, 400), rng.uniform(-5, 5), 0.0], p=[0.7, 0.2, 0.1]))
    ppm = float(np.clip(ppm, -0.5e6 / (n + prefix), 0.5e6 / (n + prefix)))
    drift = ppm * 1e-6 * (n + prefix)
    step = float(rng.uniform(-0.2, 0.2))
    warm = bool(rng.integers(0, 2))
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
                enables=enables, kind=str(kind), snr=snr, ppm=ppm, step=step, warm=warm,
                level=level, floor=floor, taps=taps)

    ku = 13 * n // 32
    sc = np.arange(-n // 2, n // 2)
    used = (np.abs(sc) >= 1) & (np.abs(sc) <= ku)
    sign = np.array(reference(n))
    dsp = 3 << (1 + d_code)

    def spectrum(time, preamble, stagger, bexp, total_move):
        delay = 2.0 + drift * time - total_move
        turn = np.exp(-2j * np.pi * np.outer(delays + delay, sc) / n)
        channel = (gains[:, :, None] * turn[None, :, :]).sum(axis=1)
        channel *= tilt[:, None] * np.exp(1j * (0.7 + step * time))
        if preamble:
            carried = used & (sc % 2 == 0)
            symbols = np.where(carried, sign, 0)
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
            # drift within the symbol as interference on the empty subcarriers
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

    def descriptor(seq, sym, move, flags, bexp):
        return dict(seq=seq & 0xFFFF, sym=sym, n_code=log2n - 8, l_code=prefix // 8,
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
    for time in range(1, distance):
        seq += 1
        move = int(rng.choice([0, 0, 1, -1, 2, -2, int(rng.integers(-40, 41))]))
        total += move
        bexp = int(rng.integers(-4, 5))
        flags = 1 << FLAG_TRAIN | 1 << FLAG_ABORT
        if not warm and rng.integers(0, 2):
            flags = int(rng.choice([0, 1 << FLAG_ABORT]))
        stream.append((descriptor(seq, j + time, move, flags, bexp),
                       spectrum(time, False, (j + time - 1) % 3, bexp, total)))
    seq += 1
    move = int(rng.choice([0, 1, -1, int(rng.integers(-40, 41))]))
    total += move
    bexp = int(rng.integers(-4, 5))
    stream.append((descriptor(seq, 0, move, 0, bexp), spectrum(distance, True, 0, bexp, total)))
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
        raise RuntimeError(f"seed made {len(observer.calls)} angle calls")
    (sd, sd_result), (u, u_result) = observer.calls
    return dict(out, sd=sd, sd_result=sd_result, u=u)


def run_spec(stream, draw, rule):
    num_ant, log2_nmax = BUILDS[draw["build"]]
    unit = SpecUnit(num_ant, log2_nmax, draw["enables"], draw["floor"])
    result = None
    for desc, received in stream:
        result = unit.symbol(desc, received, rule)
    return result


# -----------------------------------------------------------------------------
# Field comparison
# -----------------------------------------------------------------------------
# model field, spec field
FIELDS = (
    ("seed_lag", "lag"), ("seed_pairs", "pairs"), ("sd", "sd"), ("seed_power", "power"),
    ("seed_angle", "alpha"), ("seed_e", "e"), ("seed_rate", "rate"), ("seed_snr", "snr"),
    ("seed_pair_term", "pair_term"), ("seed_significance", "significance"),
    ("seed_precision", "precision"), ("seed_significant", "significant"),
    ("seed_precise", "precise"), ("seed_floor", "floor"), ("seed_gate", "gate"),
    ("seed_plausible", "plausible"), ("seed_kept", "kept"), ("u", "u"), ("seed_beta", "beta"),
    ("seed_phase", "phase"), ("seed_points", "points"), ("seed_in_range", "in_range"),
    ("seed_phase_significance", "phase_significance"),
    ("seed_phase_precision", "phase_precision"), ("seed_phase_gate", "phase_gate"),
    ("seed_phase_kept", "phase_kept"),
)


def compare(model, spec):
    """Fields that differ; a field that only one side gives counts as a difference."""
    diffs = []
    for mine, theirs in FIELDS:
        a, b = model.get(mine), spec.get(theirs)
        if a is None and b is None:
            continue
        if isinstance(a, (bool, np.bool_)):
            a = bool(a)
        if a != b:
            diffs.append((mine, a, b))
    mag, _, shift = model["sd_result"]
    if (mag, shift) != (spec["sd_magnitude"], spec["sd_shift"]):
        diffs.append(("Sd magnitude and shift", (mag, shift),
                      (spec["sd_magnitude"], spec["sd_shift"])))
    return diffs


def capped(draw):
    """True where the lag buffer holds the seed lag below 3N/(8d)."""
    log2n = draw["n"].bit_length() - 1
    log2d = draw["distance"].bit_length() - 1
    _, log2_nmax = BUILDS[draw["build"]]
    _, extra = lag_exponents(log2n, 1 + draw["d_code"], log2d, log2_nmax, True)
    return extra < 2 - log2d


def check(rule, count, seed_value, builds, verbose=False):
    observer = Observer()
    rng = np.random.default_rng(seed_value)
    tally = dict(cases=0, seeds=0, kept_model=0, kept_spec=0, phase_model=0, phase_spec=0,
                 capped=0, capped_kept=0, failed=0)
    by_field = {}
    coverage = {}
    examples = []
    start = time.time()
    try:
        cases(rule, count, rng, builds, verbose, observer, tally, by_field, coverage, examples)
    finally:
        observer.close()
    tally["coverage"] = coverage
    return tally, by_field, examples, time.time() - start


def cases(rule, count, rng, builds, verbose, observer, tally, by_field, coverage, examples):
    for number in range(count):
        stream, draw = draw_case(rng, builds[number % len(builds)])
        model = run_model(stream, draw, observer)
        spec = run_spec(stream, draw, rule)
        tally["cases"] += 1
        if (model is None) != (spec is None):
            diffs = [("seeds", model is not None, spec is not None)]
        elif model is None:
            continue
        else:
            tally["seeds"] += 1
            tally["capped"] += capped(draw)
            tally["capped_kept"] += capped(draw) and bool(model["seed_kept"])
            tally["kept_model"] += bool(model["seed_kept"])
            tally["kept_spec"] += spec["kept"]
            tally["phase_model"] += bool(model["seed_phase_kept"])
            tally["phase_spec"] += spec["phase_kept"]
            reach = (("ΣA ≤ ΣE", spec["snr"] is None), ("S_SAT", spec["snr"] == rule.s_sat),
                     ("zero Sd", spec["sd"] == (0, 0)), ("weight shifts", any(spec["shifts"])),
                     ("significant only", spec.get("significant") and not spec.get("precise")),
                     ("precise only", spec.get("precise") and not spec.get("significant")),
                     ("bound fails", not spec["plausible"]), ("e beyond E(N)", not spec["in_range"]),
                     (f"d {draw['distance']}", True))
            for name, hit in reach:
                coverage[name] = coverage.get(name, 0) + bool(hit)
            diffs = compare(model, spec)
        if diffs:
            tally["failed"] += 1
            for field, _, _ in diffs:
                by_field[field] = by_field.get(field, 0) + 1
            examples.append((number, draw, diffs))
        if verbose:
            print(number, draw, diffs or "same")


# -----------------------------------------------------------------------------
# Angle unit on its edges
# -----------------------------------------------------------------------------
def angle_edges(rng, count):
    """Angle unit of the model against the specification on edge vectors."""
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
        theirs = chest.angle_of(x, y)
        mine = normalized_angle(x, y)
        if tuple(int(v) for v in theirs) != mine:
            diffs.append(((x, y), tuple(int(v) for v in theirs), mine))
    return len(vectors), diffs


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def describe(draw):
    snr = {"noisy": f"{draw['snr']:.1f} dB", "loud": f"{draw['snr']:.1f} dB near full scale",
           "noiseless": "noiseless", "noise alone": "noise alone"}[draw["kind"]]
    return (f"{draw['build']} N {draw['n']} D {3 << (1 + draw['d_code'])} d {draw['distance']} "
            f"K {draw['k']} L {draw['prefix']} enables {draw['enables']:#x} {snr} "
            f"{draw['ppm']:+.1f} ppm, {draw['step']:+.3f} rad per symbol, "
            f"{'after a preamble' if draw['warm'] else 'from reset'}, floor {draw['floor']}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rule", choices=("seed_lag", "text"), default="seed_lag")
    parser.add_argument("--count", type=int, default=400)
    parser.add_argument("--seed", type=int, default=CASE_SEED)
    parser.add_argument("--build", choices=("large", "small", "both"), default="both")
    parser.add_argument("--show", type=int, default=5, help="cases printed per field")
    parser.add_argument("--norm", choices=("signed", "magnitude"), default="signed",
                        help="bit length of a negative part in the normalization")
    parser.add_argument("--verbose", action="store_true")
    args = parser.parse_args()

    if args.rule == "text":
        constants, source = spec_constants(), f"{SPEC.relative_to(ROOT)}"
    else:
        constants, source = model_constants(), "the model (the specification gives none)"
    rule = Rule(args.rule, constants)
    print(f"rule {args.rule}, constants from {source}: S_FLOOR {rule.s_floor}, Q_SIG "
          f"{rule.q_sig}, Q_ABS {rule.q_abs}, Q_SIG_P {rule.q_sig_phase}, Q_ABS_P "
          f"{rule.q_abs_phase}, terms {rule.width} bits")

    other = "magnitude" if args.norm == "signed" else "signed"
    NORM_READING[0] = other
    vectors, other_diffs = angle_edges(np.random.default_rng(args.seed + 1), 2000)
    NORM_READING[0] = args.norm
    vectors, angle_diffs = angle_edges(np.random.default_rng(args.seed + 1), 2000)
    print(f"angle unit: {vectors} vectors, {len(angle_diffs)} differ with the {args.norm} "
          f"bit length, {len(other_diffs)} with the {other} one")
    for vector, theirs, mine in angle_diffs[:args.show]:
        print(f"  {vector}: model {theirs}, specification {mine}")

    builds = ("large", "small") if args.build == "both" else (args.build,)
    tally, by_field, examples, seconds = check(rule, args.count, args.seed, builds, args.verbose)
    print(f"{tally['cases']} cases, {tally['seeds']} seeding preambles in {seconds:.0f} s, "
          f"{tally['capped']} of them with the lag held by the lag buffer "
          f"({tally['capped_kept']} taken)")
    print(f"slope seeds taken: model {tally['kept_model']}, specification {tally['kept_spec']}; "
          f"common-phase seeds taken: model {tally['phase_model']}, "
          f"specification {tally['phase_spec']}")
    print("seeding preambles by kind: " + ", ".join(
        f"{name} {hits}" for name, hits in sorted(tally["coverage"].items())))
    print(f"cases that differ: {tally['failed']}")
    for field, hits in sorted(by_field.items(), key=lambda item: -item[1]):
        print(f"  {field:28s} {hits}")
    shown = {}
    for number, draw, diffs in examples:
        fields = [f for f, _, _ in diffs]
        if all(shown.get(f, 0) >= args.show for f in fields):
            continue
        for f in fields:
            shown[f] = shown.get(f, 0) + 1
        print(f"case {number}: {describe(draw)}")
        for field, theirs, mine in diffs:
            print(f"    {field}: model {theirs}, specification {mine}")
    if angle_diffs or tally["failed"] or not tally["seeds"]:
        print("FAIL")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
