# =============================================================================
# weight_sets.py : realizations and criteria of the antenna weight study
# =============================================================================
"""Draws the closed-loop realizations and acquisition streams of the
selection and target sets, runs them with the release sums and with weight
rules, and counts the acceptance criteria. Model only, no simulator.

Each seed gives one loop realization and one acquisition stream. Antenna 0
is the best antenna of every realization, and the class names what the other
antennas carry:

noisier   the same channel power with 3 to 25 dB more noise
weak      a channel 6 to 25 dB weaker at equal noise
dead      no signal at equal noise
quiet     no signal with 20 dB less noise
equal     the same SNR
"""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import loop_model as lm  # noqa: E402  (puts the unit models on the path)
import acq_model as am  # noqa: E402
import scenario  # noqa: E402
from test_top_tracking import (Config, add_noise, constellation_snr,  # noqa: E402
                               frame_windows, sample_cycles, subcarrier_sigma)
from vzmodel import channel, rx  # noqa: E402
from vztop import HDL  # noqa: E402

BUILDS = {"small": (2, 11), "large": (4, 12)}
CLASSES = ("noisier", "weak", "dead", "quiet", "equal")
FRAMES = 3
LOOP_L = 32

# acceptance criteria
SNR_MARGIN = 0.25        # dB below alone or release allowed per realization
COUNT_MARGIN = 2         # NOISI regions and taken CFO estimates against alone
CFO_BOUND = 0.05         # subcarrier
FLOOR = 0.25             # correlator floor of the reference coefficient


# -----------------------------------------------------------------------------
# Loop realizations
# -----------------------------------------------------------------------------
def stimulus(cfg, num_ant, paths, snrs, seed, cfo=0.0, drift=0.0):
    """Frames through paths, one noise level per connected antenna in dB per
    subcarrier of a unit channel, noise from the start of the lead-in, as the
    top-level tests add it. cfo is in subcarriers."""
    connected = list(range(len(paths)))
    stim = scenario.build([cfg] * FRAMES, num_ant, connected, paths=paths, seed=seed,
                          cfo=cfo / cfg.n, drift=drift)
    end = FRAMES * cfg.frame_len
    for number, (antenna, snr) in enumerate(zip(connected, snrs)):
        if snr is None:
            continue
        cycles = sample_cycles(stim, -stim.lead, end)
        add_noise(stim, *cycles, subcarrier_sigma(cfg, snr), [antenna], seed + 7 * number)
    return stim


def group_samples(stim, num_ant):
    """Samples of every antenna by group; antennas without strobes are zero."""
    rows = []
    for a in range(num_ant):
        picked = np.flatnonzero(stim.strobes.valid[:, a])
        rows.append((stim.strobes.i[picked, a], stim.strobes.q[picked, a]))
    count = max(len(i) for i, _ in rows)
    x_i = np.zeros((num_ant, count), dtype=np.int64)
    x_q = np.zeros((num_ant, count), dtype=np.int64)
    for a, (i, q) in enumerate(rows):
        x_i[a, :len(i)], x_q[a, :len(q)] = i, q
    return x_i, x_q


class Delivered:
    def __init__(self, symbol):
        self.seq = symbol.seq
        self.beats = symbol.beats
        self.users = [dict(abort=0)]


def run(stim, cfg, build, ant_en, **rules):
    """Combined SNR of frames 1 and 2 after lock, with the loop trace."""
    num_ant, log2_nmax = BUILDS[build]
    x_i, x_q = group_samples(stim, num_ant)
    loop = lm.Loop(x_i, x_q, cfg, lm.Settings(num_ant=num_ant, log2_nmax=log2_nmax,
                                              ant_en=ant_en, **rules))
    out = loop.run()
    if out is None:
        return dict(snr=None, wrong=None, loop=loop, out=None, windows=[])
    windows = lm.captured(out["windows"])
    settings = rx.Settings(num_ant=num_ant, log2_nmax=log2_nmax, ant_en=ant_en,
                           tf_shift=HDL["RV_CE_TF_SHIFT"], noise_floor=HDL["RV_CE_NOISE_FLOOR"],
                           llr_scale=255, symbol_mode=1)
    symbols = [Delivered(s) for s in rx.Chain(settings).run(windows) if s.is_data]
    base = out["lock_frame"]
    snr, wrong, _ = constellation_snr(stim, frame_windows(windows, base, {1, 2}), symbols, base)
    return dict(snr=snr, wrong=wrong, loop=loop, out=out, windows=windows)


def proposed(rule):
    """Settings of the proposed design for a weight rule."""
    return dict(acq_weights=rule, sbc_weights="acq", sbc_round=True, dc_share="antenna")


def summary(result):
    """Lock, SNR, NOISI regions, taken CFO estimates and the reference shifts."""
    if result["out"] is None:
        return dict(found=False, snr=None, noisi=0, taken=0, regions=0, shifts=None)
    est = [e.data for e in result["loop"].events if e.kind == "est"]
    return dict(found=True, snr=result["snr"], noisi=sum(d["noisi"] for d in est),
                taken=sum(d["taken"] and d["cfo_ok"] for d in est), regions=len(est),
                shifts=tuple(result["out"]["found"]["shifts"]))


def draw_loop(seed, kind=None, build=None, best=None, others=None, offset=None):
    """One loop realization; arguments given fix the drawn values."""
    rng = np.random.default_rng(seed)
    drawn_build = "small" if rng.random() < 0.5 else "large"
    build = build or drawn_build
    drawn_others = 1 if build == "small" else int(rng.integers(1, 4))
    others = others or drawn_others
    drawn_kind = CLASSES[int(rng.integers(len(CLASSES)))]
    kind = kind or drawn_kind
    drawn_best = float(rng.uniform(5.0, 30.0))
    best = drawn_best if best is None else best
    cfo = float(rng.uniform(-0.9, 0.9))
    drift = float(rng.uniform(-400e-6, 400e-6)) if rng.random() < 1 / 3 else 0.0
    gains, snrs = [1.0], [best]
    for _ in range(others):
        if kind == "noisier":
            gains.append(1.0)
            snrs.append(best - (float(rng.uniform(3.0, 25.0)) if offset is None else offset))
        elif kind == "weak":
            weaker = float(rng.uniform(6.0, 25.0)) if offset is None else offset
            gains.append(10 ** (-weaker / 20))
            snrs.append(best)
        elif kind == "dead":
            gains.append(0.0)
            snrs.append(best)
        elif kind == "quiet":
            gains.append(0.0)
            snrs.append(best + 20.0)
        else:
            gains.append(1.0)
            snrs.append(best)
    phases = rng.uniform(size=len(gains))
    paths = [channel.Multipath(np.zeros(1, dtype=np.int64),
                               np.array([g * np.exp(2j * np.pi * p)]))
             for g, p in zip(gains, phases)]
    bits = 2 if best < 18 else 4 if best < 24 else 6
    return dict(seed=seed, build=build, kind=kind, best=best, snrs=snrs, gains=gains,
                cfo=cfo, drift=drift, paths=paths, bits=bits, used=len(gains))


def loop_config(sc):
    return Config(n=256, l=LOOP_L, b=8, d=12, bits=sc["bits"], k=6)


def loop_stimulus(sc):
    cfg = loop_config(sc)
    num_ant = BUILDS[sc["build"]][0]
    return cfg, stimulus(cfg, num_ant, sc["paths"], sc["snrs"], sc["seed"], sc["cfo"],
                         sc["drift"])


def loop_eval(sc, rules, with_release=True):
    """Summaries of antenna 0 alone, the release, every rule and the front
    end on antenna 0 alone with every used antenna enabled, which separates
    a loss after the FFT from one in the front end."""
    cfg, stim = loop_stimulus(sc)
    used = (1 << sc["used"]) - 1
    out = dict(alone=summary(run(stim, cfg, sc["build"], 1)))
    if with_release:
        out["release"] = summary(run(stim, cfg, sc["build"], used))
        off = (0,) + (40,) * (BUILDS[sc["build"]][0] - 1)
        out["front"] = summary(run(stim, cfg, sc["build"], used, acq_weights=off,
                                   sbc_weights=off))
    for name, rule in rules.items():
        out[name] = summary(run(stim, cfg, sc["build"], used, **proposed(rule)))
    return out


# -----------------------------------------------------------------------------
# Acquisition streams
# -----------------------------------------------------------------------------
def search(r_i, r_q, n, l, thresh, rule=None, dc=True, dc_share="total"):
    """Found events of a search over a stream of groups (groups, antennas),
    with the release sums (rule None) or a weight rule."""
    t_i, t_q = r_i.T.astype(np.int64), r_q.T.astype(np.int64)
    ants, total = t_i.shape
    sums = lm.antenna_sums(t_i, t_q, n, n, total)
    enabled = [True] * ants
    shifts = np.zeros((ants, total - n), dtype=np.int64)
    if rule is not None:
        measured = lm.weight_shifts(*sums[:4], rule, enabled, n)
        lag = lm.Settings.weight_lag if rule.lag is None else rule.lag
        if rule.hold:
            shifts = lm.held(measured, sums, enabled, thresh, lag)
        else:
            shifts = lm.delayed(measured, lag)
    pr, pi, ec, eh, *dc_sums = lm.combine(sums, shifts, enabled)
    r = np.maximum(ec, eh)
    above, prm, pim = am.metric(pr, pi, r, thresh)
    rm = r >> np.maximum(0, am.bitlen(r) - am.NORM_W)
    flag = None
    if dc and dc_share == "antenna":
        flag = lm.dc_flag_per_antenna(sums, n, enabled)
    elif dc and dc_share == "both":
        flag = lm.dc_flag_per_antenna(sums, n, enabled) | \
            am.dc_flag(r, dc_sums, np.full(r.size, n))
    elif dc and dc_share == "unweighted":
        flag = am.dc_flag(r, lm.unweighted_dc(sums, enabled), np.full(r.size, n))
    elif dc:
        flag = am.dc_flag(r, dc_sums, np.full(r.size, n))
    times = np.arange(n, total)
    found, _ = am.run_logic(times, above, np.ones(times.size, bool), prm, pim, rm, 16,
                            np.full(times.size, n), l, np.ones(times.size, bool), [], dc=flag)
    for f in found:
        k = f["ref_group"]
        f["shifts"] = [int(v) for v in shifts[:, k]]
        (na, xa), (nb, xb) = am.reduced_pair(prm, pim, rm, k)
        f["coef"] = na * 2.0 ** xa / (nb * 2.0 ** xb) if nb else 0.0
    return found


def draw_acq(seed, kind=None, ants=None, snr=None, thresh=None, n=None, l=None):
    """One acquisition stream; arguments given fix the drawn values."""
    rng = np.random.default_rng([seed, 1])
    pick = rng.random()
    drawn = (CLASSES[int(rng.integers(len(CLASSES)))] if pick < 0.8 else
             "pulses" if pick < 0.9 else "coherent")
    kind = kind or drawn
    drawn_n = int(rng.choice([256, 512, 1024, 2048, 4096]))
    n = n or (drawn_n if kind != "pulses" else min(drawn_n, 512))
    drawn_l = int(rng.choice([max(8, n // 32), n // 4]))
    l = l or drawn_l
    drawn_ants = int(rng.choice([2, 4]))
    ants = ants or drawn_ants
    drawn_snr = float(rng.uniform(5.0, 30.0))
    snr = drawn_snr if snr is None else snr
    drawn_thresh = float(rng.choice([0.25, 0.5]))
    thresh = thresh or drawn_thresh
    return dict(seed=seed, kind=kind, n=n, l=l, ants=ants, snr=snr, thresh=thresh,
                cfo=float(rng.uniform(-0.9, 0.9)), multipath=bool(rng.random() < 0.3),
                stream_seed=int(rng.integers(1 << 31)))


def acq_stream(sc):
    """Groups (groups, antennas) and the true t0 list of a drawn stream."""
    rng = np.random.default_rng(sc["stream_seed"])
    n, l, ants, kind = sc["n"], sc["l"], sc["ants"], sc["kind"]
    if kind == "pulses":
        return pulse_stream(rng, n, ants) + ([],)
    rms = 3000.0
    sigma = rms / np.sqrt(10 ** (sc["snr"] / 10))
    gains, sigmas = [1.0], [sigma]
    for _ in range(ants - 1):
        if kind == "noisier":
            gains.append(1.0)
            sigmas.append(sigma * 10 ** (float(rng.uniform(3.0, 25.0)) / 20))
        elif kind == "weak":
            gains.append(10 ** (-float(rng.uniform(6.0, 25.0)) / 20))
            sigmas.append(sigma)
        elif kind == "dead":
            gains.append(0.0)
            sigmas.append(sigma)
        elif kind == "quiet":
            gains.append(0.0)
            sigmas.append(sigma / 10)
        else:
            gains.append(1.0)
            sigmas.append(sigma)
    common = np.exp(2j * np.pi * rng.random())
    paths = []
    for g in gains:
        if kind in ("noisier", "weak", "dead", "quiet") and sc["multipath"] and l >= 32:
            paths.append(g * channel.exponential_pdp(rng, min(128, l), 12.0).impulse())
        elif kind == "coherent":
            paths.append(np.array([common]))
        else:
            paths.append(np.array([g * np.exp(2j * np.pi * rng.random())]))
    lead = int(rng.integers(n, 2 * n))
    r_i, r_q, t0s = am.make_stream(n, l, 1, 2, lead, rng, 300.0, sc["cfo"], ants, rms=rms,
                                   tail=n, paths=paths)
    for a in range(ants):
        for part in (r_i, r_q):
            noisy = part[:, a] + rng.normal(0, sigmas[a] / np.sqrt(2), len(part))
            part[:, a] = np.clip(np.round(noisy), -32768, 32767)
    return r_i, r_q, t0s


def pulse_stream(rng, n, ants, pulses=8):
    """DC pulses of 5 % of full scale and N/2 ± 3N/16 groups on one antenna,
    in noise of 30 to 300 LSB rms per component, through the search gear."""
    gap = 4 * n
    total = 3 * n + pulses * gap
    levels = rng.uniform(30.0, 300.0, ants)
    x_i = np.round(rng.normal(0, 1, (ants, total)) * levels[:, None]).astype(np.int64)
    x_q = np.round(rng.normal(0, 1, (ants, total)) * levels[:, None]).astype(np.int64)
    target = int(rng.integers(ants))
    amp = 0.05 * 32768
    for p in range(pulses):
        start = 3 * n + p * gap
        width = int(rng.integers(n // 2 - 3 * n // 16, n // 2 + 3 * n // 16))
        phase = np.exp(2j * np.pi * rng.random())
        x_i[target, start:start + width] += int(round(amp * phase.real))
        x_q[target, start:start + width] += int(round(amp * phase.imag))
    x_i, x_q = np.clip(x_i, -32768, 32767), np.clip(x_q, -32768, 32767)
    y_i, y_q = lm.dc_remove(x_i, x_q, (1 << ants) - 1, 14, n.bit_length() - 9, None)
    return y_i.T, y_q.T


def score_found(found, t0s, n, cfo):
    """Misses, extra runs, worst position and CFO errors, references below
    the floor."""
    out = dict(missed=0, extra=0, pos=0, cfo=0.0, low=0, runs=len(t0s))
    used = set()
    for t0 in t0s:
        near = [f for f in found if abs(lm.signed(f["pre"] - t0, 32)) <= n // 4]
        if not near:
            out["missed"] += 1
            continue
        f = min(near, key=lambda e: abs(lm.signed(e["pre"] - t0, 32)))
        used.update(id(e) for e in near)
        out["pos"] = max(out["pos"], abs(lm.signed(f["pre"] - t0, 32)))
        out["cfo"] = max(out["cfo"], abs(lm.signed(f["inc"], 32) * n / 2 ** 32 - cfo))
        out["low"] += f["coef"] < FLOOR
    out["extra"] = sum(id(f) not in used for f in found)
    return out


def acq_eval(sc, rules, with_release=True):
    """Scores of antenna 0 alone, the release and every rule on one stream."""
    r_i, r_q, t0s = acq_stream(sc)
    n, l, thresh = sc["n"], sc["l"], int(sc["thresh"] * 65536)
    runs = dict(alone=(r_i[:, :1], r_q[:, :1], None, "total"))
    if with_release:
        runs["release"] = (r_i, r_q, None, "total")
    for name, rule in rules.items():
        runs[name] = (r_i, r_q, rule, "antenna")
    out = {}
    for name, (s_i, s_q, rule, share) in runs.items():
        found = search(s_i, s_q, n, l, thresh, rule, dc_share=share)
        out[name] = score_found(found, t0s, n, sc["cfo"])
        if sc["kind"] == "coherent" and name != "alone":
            free = search(s_i, s_q, n, l, thresh, rule, dc=False, dc_share=share)
            out[name]["dc_rejected"] = score_found(free, t0s, n, sc["cfo"])["missed"] < \
                out[name]["missed"]
    return out


def draw_noise(seed):
    """One noise-only stream: antenna 0 at 300 LSB rms per component, the
    others equal or 0 to 25 dB noisier."""
    rng = np.random.default_rng([seed, 2])
    ants = int(rng.choice([2, 4]))
    equal = bool(rng.random() < 0.5)
    louder = [0.0] + [0.0 if equal else float(rng.uniform(0.0, 25.0)) for _ in range(ants - 1)]
    return dict(seed=seed, ants=ants, equal=equal, louder=louder,
                n=int(rng.choice([256, 512, 1024, 2048, 4096])),
                thresh=float(rng.choice([0.25, 0.5])), stream_seed=int(rng.integers(1 << 31)))


def noise_eval(sc, rules):
    """Runs reported on a noise-only stream of 32 N groups after the first N."""
    rng = np.random.default_rng(sc["stream_seed"])
    n, total = sc["n"], 33 * sc["n"]
    levels = 300.0 * 10 ** (np.array(sc["louder"]) / 20)
    r_i = np.clip(np.round(rng.normal(0, 1, (total, sc["ants"])) * levels), -32768, 32767)
    r_q = np.clip(np.round(rng.normal(0, 1, (total, sc["ants"])) * levels), -32768, 32767)
    thresh = int(sc["thresh"] * 65536)
    out = dict(release=len(search(r_i, r_q, n, n // 8, thresh)))
    for name, rule in rules.items():
        out[name] = len(search(r_i, r_q, n, n // 8, thresh, rule, dc_share="antenna"))
    return out


# -----------------------------------------------------------------------------
# Criteria
# -----------------------------------------------------------------------------
def loop_flags(res, name):
    """Criteria L1 to L4 that one realization violates."""
    alone, rule, release = res["alone"], res[name], res.get("release")
    flags = []
    if alone["found"] and not rule["found"]:
        flags.append("L1")
    if alone["snr"] is not None and (rule["snr"] is None
                                     or rule["snr"] < alone["snr"] - SNR_MARGIN):
        flags.append("L2")
    if release is not None and release["snr"] is not None and (
            rule["snr"] is None or rule["snr"] < release["snr"] - SNR_MARGIN):
        flags.append("L3")
    if alone["found"] and rule["found"] and (rule["noisi"] > alone["noisi"] + COUNT_MARGIN
                                             or rule["taken"] < alone["taken"] - COUNT_MARGIN):
        flags.append("L4")
    return flags


def loop_violations(loop, name):
    """L1 to L4 per realization and the L2 class means of one rule. after
    counts the realizations below alone by more than the margin in which the
    front end on antenna 0 alone is below as well."""
    bad = dict(L1=0, L2=0, L3=0, L4=0)
    after = 0
    diffs = {kind: [] for kind in CLASSES}
    for sc, res in loop:
        alone, rule, release = res["alone"], res[name], res.get("release")
        if alone["found"] and not rule["found"]:
            bad["L1"] += 1
        if alone["snr"] is not None:
            if rule["snr"] is None:
                bad["L2"] += 1
            else:
                diff = rule["snr"] - alone["snr"]
                diffs[sc["kind"]].append(diff)
                bad["L2"] += diff < -SNR_MARGIN
                front = res.get("front", {}).get("snr")
                after += diff < -SNR_MARGIN and front is not None and \
                    front < alone["snr"] - SNR_MARGIN
        if release is not None and release["snr"] is not None and (
                rule["snr"] is None or rule["snr"] < release["snr"] - SNR_MARGIN):
            bad["L3"] += 1
        if alone["found"] and rule["found"] and (
                rule["noisi"] > alone["noisi"] + COUNT_MARGIN
                or rule["taken"] < alone["taken"] - COUNT_MARGIN):
            bad["L4"] += 1
    bad["L2"] += sum(1 for v in diffs.values() if v and np.mean(v) < 0)
    return bad, diffs, after


def acq_violations(acq, name, noise=()):
    """A1 to A4 of one rule."""
    bad = dict(A1=0, A2=0, A3=0, A4=0)
    for _, res in noise:
        bad["A4"] += res[name] > res["release"]
    totals = {}
    for sc, res in acq:
        got = res[name]
        kind = sc["kind"]
        if kind == "pulses":
            bad["A3"] += (got["extra"] + got["runs"] - got["missed"]) > 0
            continue
        if kind == "coherent":
            bad["A3"] += bool(got.get("dc_rejected"))
            continue
        if kind == "equal" and sc["thresh"] == 0.5:
            bad["A1"] += (got["missed"] > 0 or got["extra"] > 0
                          or got["pos"] > sc["n"] // 32 + 8 or got["cfo"] >= CFO_BOUND)
        cell = totals.setdefault(kind, dict(missed=0, alone_missed=0, low=0, alone_low=0))
        cell["missed"] += got["missed"]
        cell["alone_missed"] += res["alone"]["missed"]
        cell["low"] += got["low"]
        cell["alone_low"] += res["alone"]["low"]
    for kind, cell in totals.items():
        if kind == "equal":
            continue
        bad["A2"] += cell["missed"] > cell["alone_missed"]
        bad["A2"] += cell["low"] > cell["alone_low"]
    return bad, totals
