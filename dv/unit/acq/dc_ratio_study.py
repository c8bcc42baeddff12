# =============================================================================
# dc_ratio_study.py : DC run test of search runs against settling offsets
# =============================================================================
"""A search run is no preamble when the largest squared sample sum of a half
window over its groups, taken per sample, reaches c times the largest lag N/2
correlation over its groups:

    max over the run of max(|D_cur|^2, |D_half|^2) / (N/2)  >=  c max over the run of |P|

The residual of a settling offset gives about 0.76 over its coefficient
whatever the noise, because the same residual fills D and P. A preamble has
no DC subcarrier, so its plateau holds |P| near R while D holds only the
leakage of its carrier offset, and the flanks of its run, where |P| is near
Ta R, do not lower the reference. The test therefore does not depend on Ta.

The pass criteria are fixed before any draw is made (CRITERIA). The rule and
c are chosen on the choosing seeds only, and every figure after that comes
from the measuring seeds, which are disjoint from the choosing seeds and from
every seed of dc_pulse_study.py and dc_share_study.py. The search gear is a
float model, rounded to integer samples. The threshold test, the share test
and the run test run on the integer sums with the RTL's truncations.
"""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import acq_model as am  # noqa: E402
from vzmodel import channel  # noqa: E402

FULL_SCALE = 1 << 15
PLATEAU = 16
NORM_W = 17
DM_TOP = 12
P_TOP = 16
SHARE_SHIFT = 3
SIGNAL_RMS = 3000.0
BLOCK = 512

SEED_CHOOSE = 71000
SEED_MEASURE = 76000

# c is taken from this grid, as c, and c^2 = a / b for the divider-free test
GRID = ((3, 16, 9, 256), (1, 4, 1, 16), (5, 16, 25, 256), (3, 8, 9, 64),
        (1, 2, 1, 4), (5, 8, 25, 64), (3, 4, 9, 16), (1, 1, 1, 1))
THRESHOLDS = (0x22A6, 0x2400, 0x2666, 0x3333, 0x4000, 0x8000)

CRITERIA = """\
Pass criteria, fixed before the draws:
  C0 a run counts as caused by DC when the noise alone of the same draw holds
     every group of the run below the threshold
  C1 on the choosing draws, no run of a DC change (pulse, single step, finite
     rise, ramp, double step) is kept at any ACQ_THRESH from 0x22A6 to 0x8000
  C2 on the choosing draws, the rule rejects no more preambles than the share
     of 1/8 does, in every group of cases (own channel, common channel,
     transmitter carrier, DC step before the preamble)
  C3 c is the grid value nearest, on a log scale, to the geometric mean of the
     lowest run ratio of DC changes and the highest run ratio of preambles on
     their own or a common channel (no carrier, no DC step)
  C4 on the measuring draws, the target case keeps no run caused by DC and
     the regressions lose no more preambles than the share of 1/8 does"""


# -----------------------------------------------------------------------------
# Search gear and integer sums
# -----------------------------------------------------------------------------
def lowpass(x, shifts):
    """Estimate read with each sample of x (antennas x time), one shift per sample."""
    est = np.zeros(x.shape, complex)
    state = np.zeros(x.shape[0], complex)
    start = 0
    while start < x.shape[1]:
        shift = shifts[start]
        stop = min(start + BLOCK, x.shape[1])
        stop = start + int(np.argmax(np.append(shifts[start:stop] != shift, True)))
        alpha = 2.0 ** -shift
        t = np.arange(stop - start)
        weighted = np.cumsum(alpha * x[:, start:stop] * (1 - alpha) ** -(t + 1), axis=1)
        weighted = np.concatenate([np.zeros((x.shape[0], 1)), weighted[:, :-1]], axis=1)
        est[:, start:stop] = (1 - alpha) ** t * (state[:, None] + weighted)
        state = est[:, stop - 1] + alpha * (x[:, stop - 1] - est[:, stop - 1])
        start = stop
    return est


def remove(x, n, shifts=None):
    if shifts is None:
        shifts = np.full(x.shape[1], 6 + int(np.log2(n)) - 8)
    y = x - lowpass(x, shifts)
    return (np.clip(np.rint(y.real), -32768, 32767).astype(np.int64),
            np.clip(np.rint(y.imag), -32768, 32767).astype(np.int64))


def window(terms, half, start):
    """Sums of the last N/2 groups, restarted at group start."""
    terms = terms.copy()
    terms[:start] = 0
    total = np.cumsum(terms)
    out = total.copy()
    out[half:] -= total[:-half]
    return out


def group_sums(yi, yq, n, start=0):
    """P, R and the sample sums of every group, group i pairing sample i + N/2
    with sample i. Valid once N/2 groups have been added from start."""
    half = n // 2
    ci, cq, hi, hq = yi[:, half:], yq[:, half:], yi[:, :-half], yq[:, :-half]
    sums = {
        "pr": window((ci * hi + cq * hq).sum(0), half, start),
        "pi": window((cq * hi - ci * hq).sum(0), half, start),
        "r": np.maximum(window((ci * ci + cq * cq).sum(0), half, start),
                        window((hi * hi + hq * hq).sum(0), half, start)),
        "dc": [window(v.sum(0), half, start) for v in (ci, cq, hi, hq)],
    }
    valid = np.zeros(ci.shape[1], bool)
    valid[start + half - 1:] = True
    sums["valid"] = valid
    return sums


def run_terms(sums, n):
    """Per group, the two values that the run test takes the largest of, as
    mantissa and exponent the way the RTL holds them.

    X = dq 2^(2t - u) with dq = max(|Dm_cur|^2, |Dm_half|^2) from the share
    test, cut to its top 12 bits: xm = dq >> v, ex = 2t - u + v.
    Y = Pm_re^2 + Pm_im^2 cut to the 16 bits of the reference pair:
    ym = lhs >> w, ey = w + 2s. X is about |D|^2/(N/2) and Y about |P|^2."""
    r = sums["r"]
    s = np.maximum(0, am.bitlen(r) - NORM_W)
    u = int(n).bit_length() - 2
    t = (s + u + 1) >> 1
    cur_re, cur_im, half_re, half_im = sums["dc"]
    dq = np.maximum((cur_re >> t) ** 2 + (cur_im >> t) ** 2,
                    (half_re >> t) ** 2 + (half_im >> t) ** 2)
    v = np.maximum(0, am.bitlen(dq) - DM_TOP)
    lhs = (sums["pr"] >> s) ** 2 + (sums["pi"] >> s) ** 2
    w = np.maximum(0, am.bitlen(lhs) - P_TOP)
    # mantissa times a power of two is exact in float64
    x = np.ldexp((dq >> v).astype(float), (2 * t - u + v).astype(int))
    y = np.ldexp((lhs >> w).astype(float), (w + 2 * s).astype(int))
    return x, y


def run_carries_dc(x, y, run, c_sq):
    """b X_max^2 >= a Y_max over the run, with c^2 = a / b."""
    a, b = c_sq
    lo, hi = run
    return b * x[lo:hi].max() ** 2 >= a * y[lo:hi].max()


class Search:
    """Threshold test, share test and run test terms of one stream."""

    def __init__(self, yi, yq, n, start=0):
        self.n = n
        self.sums = group_sums(yi, yq, n, start)
        self.share = am.dc_flag(self.sums["r"], self.sums["dc"], np.full(len(self.sums["r"]), n))
        self.x, self.y = run_terms(self.sums, n)
        self.metric = (np.hypot(self.sums["pr"].astype(float), self.sums["pi"].astype(float))
                       / np.maximum(self.sums["r"], 1))

    def runs(self, ta_code):
        """Runs of PLATEAU to 2N groups. A run can start only after a valid
        group below the threshold."""
        s = self.sums
        above, _, _ = am.metric(s["pr"], s["pi"], s["r"], ta_code)
        above &= s["valid"]
        first = int(np.argmax(s["valid"]))
        lead = first
        while lead < len(above) and above[lead]:
            above[lead] = False
            lead += 1
        edges = np.flatnonzero(np.diff(np.concatenate([[0], above.astype(int), [0]])))
        return [(a, b) for a, b in zip(edges[::2], edges[1::2]) if PLATEAU <= b - a <= 2 * self.n]

    def rejects(self, run, rule):
        share = bool(self.share[run[0]:run[1]].any())
        if rule == "share":
            return share
        ratio = run_carries_dc(self.x, self.y, run, rule[1])
        return ratio or share if rule[0] == "either" else ratio

    def run_value(self, run):
        """X_max / sqrt(Y_max) of the run, about the ratio that c is set against."""
        return float(self.x[run[0]:run[1]].max() / np.sqrt(max(self.y[run[0]:run[1]].max(), 1.0)))


# -----------------------------------------------------------------------------
# DC changes on noise
# -----------------------------------------------------------------------------
def noise(rng, antennas, total, rms):
    """Complex noise of rms per antenna."""
    sigma = rms / np.sqrt(2)
    shape = (antennas, total)
    return sigma * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))


def dc_stream(rng, n, antennas, rms, amplitude, kind):
    """Offset changes on antenna 0, with the noise alone beside them. Pulses are
    N/2 + j N/32 groups wide for j = -6..6 and 3N apart. The other kinds come
    6N apart in the shapes of dc_pulse_study.py, with single steps added."""
    lead = 3 * n
    count = 13 if kind == "pulse" else 6
    spacing = 3 * n if kind == "pulse" else 6 * n
    base = noise(rng, antennas, lead + count * spacing + 3 * n, rms)
    offset = amplitude * FULL_SCALE * np.exp(2j * np.pi * rng.random())
    level = np.zeros(base.shape[1], complex)
    for j in range(count):
        begin = lead + spacing * j
        t = np.arange(base.shape[1] - begin)
        scale = 2.0 ** (j % 4 - 3)
        if kind == "pulse":
            level[begin:begin + n // 2 + (j - 6) * n // 32] += offset
            continue
        if kind == "step":
            shape = (t >= 0).astype(float)
        elif kind == "rise":
            shape = 1 - np.exp(-t / (scale * n))
        elif kind == "ramp":
            shape = np.minimum(t / (2 * scale * n), 1)
        else:
            shape = 0.5 * (t >= 0) + 0.5 * (t >= (0.25 + 0.125 * (j % 4)) * n)
        level[begin:] += offset * shape * (-1) ** j
    x = base.copy()
    x[0] += level
    return x, base


def dc_runs(rng, n, antennas, rms, amplitude, kind, thresholds):
    """Runs of the DC stream per threshold that are caused by DC (C0), each
    as (search, run), and the search of the noise alone."""
    x, base = dc_stream(rng, n, antennas, rms, amplitude, kind)
    with_dc = Search(*remove(x, n), n)
    alone = Search(*remove(base, n), n)
    return caused_by_dc(with_dc, alone, thresholds), alone


def caused_by_dc(with_dc, alone, thresholds):
    out = {}
    for ta in thresholds:
        above, _, _ = am.metric(alone.sums["pr"], alone.sums["pi"], alone.sums["r"], ta)
        out[ta] = [(with_dc, run) for run in with_dc.runs(ta) if not above[run[0]:run[1]].any()]
    return out


DC_CASES = [(kind, n, antennas, rms, amplitude)
            for kind in ("pulse", "step", "rise", "ramp", "double")
            for n in (256, 512, 1024)
            for antennas in (1, 2, 4)
            for rms in (150.0, 300.0, 600.0)
            for amplitude in (0.02, 0.05, 0.1, 0.3)
            if kind == "pulse" or (n != 512 and rms != 600.0)]


# -----------------------------------------------------------------------------
# Preambles
# -----------------------------------------------------------------------------
def preamble_stream(rng, n, l, antennas, snr, cfo, kind, extra):
    """Two frames after two data symbols with a settled offset of 4 % on each
    antenna. kind own: own channel per antenna, common: one channel for all,
    carrier: flat own phases with a transmitter carrier extra dB below the
    signal for the burst, step: a DC step of extra signal rms on antenna 0,
    a random lead of -0.5N to 2N before t0."""
    if kind == "common":
        paths = [channel.exponential_pdp(rng, l, l / 4).impulse() if l >= 32
                 else np.array([np.exp(2j * np.pi * rng.random())])] * antennas
    elif kind == "carrier":
        paths = [np.array([np.exp(2j * np.pi * rng.random())]) for _ in range(antennas)]
    elif l >= 32:
        paths = [channel.exponential_pdp(rng, l, l / 4).impulse() for _ in range(antennas)]
    else:
        paths = None
    out_i, out_q, t0s = am.make_stream(n, l, 3, 2, 2 * n, rng, snr, cfo, antennas,
                                       head=2, paths=paths, rms=SIGNAL_RMS)
    x = (out_i + 1j * out_q).T.astype(complex)
    if kind == "carrier":
        t = np.arange(x.shape[1])
        burst = (t >= 2 * n) & (t < t0s[-1] + 4 * (n + l))
        tone = SIGNAL_RMS * 10 ** (extra / 20) * np.exp(2j * np.pi * (rng.random() + cfo * t / n))
        x += np.array([path[0] for path in paths])[:, None] * (tone * burst)[None, :]
    if kind == "step":
        lead = int(rng.uniform(-0.5, 2.0) * n)
        x[0, t0s[0] - lead:] += extra * SIGNAL_RMS * np.exp(2j * np.pi * rng.random())
        t0s = t0s[:1]
    x += (0.04 * FULL_SCALE * np.exp(2j * np.pi * rng.random(antennas)))[:, None]
    return x, t0s


def preamble_runs(search, n, l, t0s, ta):
    """The run that holds the middle of each plateau, None where none does."""
    runs = search.runs(ta)
    out = []
    for t0 in t0s:
        middle = t0 + n // 2 - 1 + l // 2
        hit = [run for run in runs if run[0] <= middle < run[1]]
        out.append(hit[0] if hit else None)
    return out


def preamble_cases(kind):
    cfos = (-0.9, -0.45, 0.0, 0.3, 0.9)
    if kind == "own":
        return [(n, l, a, snr, cfo, 0.0) for n in (256, 512, 1024) for l in (8, n // 8, n // 4)
                for a in (1, 2, 4) for snr in (5, 10, 30) for cfo in cfos]
    if kind == "common":
        return [(n, l, a, snr, cfo, 0.0) for n in (256, 512) for l in (8, n // 8, n // 4)
                for a in (2, 3, 4) for snr in (5, 10, 30) for cfo in cfos]
    if kind == "carrier":
        return [(n, l, a, snr, cfo, level) for n in (256, 1024) for l in (8, n // 4)
                for a in (1, 2, 4) for snr in (5, 30) for cfo in cfos
                for level in (-20.0, -12.0, -9.0, -6.0)]
    return [(n, n // 8, a, snr, 0.3, size) for n in (256, 1024) for a in (1, 2)
            for snr in (5, 30) for size in (0.5, 1.0, 2.0, 4.0, 8.0, 16.0) for _ in range(3)]


# -----------------------------------------------------------------------------
# Relock after a DC step in lock, and preambles after an N change
# -----------------------------------------------------------------------------
def relock_case(rng, n, antennas, snr, size):
    """A DC step of size signal rms on antenna 0 while locked at gear 14, lock
    lost at a random point of the frame before the preamble, K 1. The search
    gear takes over at the loss and the sums restart N/2 + 16 groups later."""
    l = n // 8
    frame = 2 * (n + l)
    out_i, out_q, t0s = am.make_stream(n, l, 1, 3, 4 * frame + 2 * n, rng, snr, 0.3, antennas,
                                       rms=SIGNAL_RMS)
    x = (out_i + 1j * out_q).T.astype(complex)
    loss = t0s[1] - int(rng.uniform(0.0, 1.0) * frame)
    x[0, loss - 3 * frame:] += size * SIGNAL_RMS * np.exp(2j * np.pi * rng.random())
    x += (0.04 * FULL_SCALE * np.exp(2j * np.pi * rng.random(antennas)))[:, None]
    ncode = int(np.log2(n)) - 8
    shifts = np.where(np.arange(x.shape[1]) < loss, 14 + ncode, 6 + ncode)
    state = x[:, :loss - 3 * frame].mean(axis=1)
    y = x - state[:, None]
    yi, yq = remove(y, n, shifts)
    start = max(0, loss + n // 2 + 16 - n // 2)
    return Search(yi, yq, n, start), [t for t in t0s if t > start], l


def n_change_case(rng, n_old, n, antennas, snr):
    """Search at n_old with the offset settled, N changed to n at a random
    point, the hold of 2N groups, the sums restarted 8 groups after it."""
    l = n // 8
    out_i, out_q, t0s = am.make_stream(n, l, 3, 3, 6 * n, rng, snr, 0.3, antennas,
                                       rms=SIGNAL_RMS)
    x = (out_i + 1j * out_q).T.astype(complex)
    change = int(rng.uniform(0.5, 1.5) * n)
    x += (0.04 * FULL_SCALE * np.exp(2j * np.pi * rng.random(antennas)))[:, None]
    shifts = np.where(np.arange(x.shape[1]) < change, int(np.log2(n_old)) - 2,
                      int(np.log2(n)) - 2)
    yi, yq = remove(x, n, shifts)
    start = change + 2 * n + 8 - n // 2
    return Search(yi, yq, n, start), [t for t in t0s if t > start], l


def top_target(n, antennas=2):
    """The noise and pulses of the small build's top-level pulse test."""
    first = 3 * n
    groups = first + 13 * 3 * n + 3 * n
    rng = np.random.default_rng(n + 9)
    sigma = 300.0 / np.sqrt(2)
    rows = sigma * (rng.normal(size=(antennas, groups)) + 1j * rng.normal(size=(antennas, groups)))
    base = np.rint(rows.real) + 1j * np.rint(rows.imag)
    x = base.copy()
    offset = np.rint(0.040 * FULL_SCALE) - 1j * np.rint(0.030 * FULL_SCALE)
    widths = np.rint(np.linspace(n // 2 - 3 * n // 16, n // 2 + 3 * n // 16, 13)).astype(int)
    for j, width in enumerate(widths):
        x[1, first + 3 * n * j:first + 3 * n * j + width] += offset
    with_dc = Search(*remove(x, n), n)
    alone = Search(*remove(base, n), n)
    return with_dc, alone, caused_by_dc(with_dc, alone, (0x2400, 0x3333))


# -----------------------------------------------------------------------------
# Choosing draws
# -----------------------------------------------------------------------------
def collect_preambles(seed, kinds, thresholds, scale=1):
    """(kind, search, run or None, n, l) for every preamble of the cases."""
    rng = np.random.default_rng(seed)
    out = []
    for kind in kinds:
        for _ in range(scale):
            for n, l, a, snr, cfo, extra in preamble_cases(kind):
                x, t0s = preamble_stream(rng, n, l, a, snr, cfo, kind, extra)
                search = Search(*remove(x, n), n)
                for ta in thresholds:
                    for run in preamble_runs(search, n, l, t0s, ta):
                        out.append((kind, ta, search, run))
    return out


def choose():
    print(f"Choosing draws: seeds {SEED_CHOOSE} (DC changes) and {SEED_CHOOSE + 1} (preambles)")
    rng = np.random.default_rng(SEED_CHOOSE)
    dc = []
    for case in DC_CASES:
        runs, _ = dc_runs(rng, *case[1:], case[0], THRESHOLDS)
        for ta in THRESHOLDS:
            dc += [(case[0], ta, search, run) for search, run in runs[ta]]
    pre = collect_preambles(SEED_CHOOSE + 1, ("own", "common", "carrier", "step"), THRESHOLDS)

    lowest = min(search.run_value(run) for _, _, search, run in dc)
    print(f"  DC runs: {len(dc)}, lowest run ratio {lowest:.3f}")
    for kind in ("pulse", "step", "rise", "ramp", "double"):
        values = [search.run_value(run) for k, _, search, run in dc if k == kind]
        if values:
            print(f"    {kind:<7} {len(values):5d} runs, lowest {min(values):.3f}")
    clean = [search.run_value(run) for kind, _, search, run in pre
             if run is not None and kind in ("own", "common")]
    highest = max(clean)
    print(f"  preamble runs (own and common channel): {len(clean)}, highest run ratio "
          f"{highest:.3f}")
    if lowest <= highest:
        print("  the ratios overlap, so no c keeps every DC run out (C1)")
    middle = np.sqrt(lowest * highest)
    c_num, c_den, a, b = min(GRID, key=lambda g: abs(np.log(g[0] / g[1] / middle)))
    print(f"  geometric mean {middle:.3f}, grid value c = {c_num}/{c_den} (c^2 = {a}/{b})")

    choice = None
    for rule in (("run", (a, b)), ("either", (a, b))):
        kept = sum(1 for _, _, search, run in dc if not search.rejects(run, rule))
        worse = {}
        for kind in ("own", "common", "carrier", "step"):
            sel = [(search, run) for k, _, search, run in pre if k == kind and run is not None]
            new = sum(search.rejects(run, rule) for search, run in sel)
            old = sum(search.rejects(run, "share") for search, run in sel)
            worse[kind] = (new, old, len(sel))
        ok = kept == 0 and all(new <= old for new, old, _ in worse.values())
        text = ", ".join(f"{k} {new}/{old} of {total}" for k, (new, old, total) in worse.items())
        print(f"  rule {rule[0]:<6}: {kept} DC runs kept (C1), preambles rejected against "
              f"the share: {text} (C2) -> {'pass' if ok else 'fail'}")
        if ok and choice is None:
            choice = rule
    kept = sum(1 for _, _, search, run in dc if not search.rejects(run, "share"))
    print(f"  share of 1/8 alone keeps {kept} of the {len(dc)} DC runs")
    if choice is None:
        print("  no rule meets C1 and C2, the run rule alone is measured")
        choice = ("run", (a, b))
    print(f"  chosen: {choice[0]} with c = {c_num}/{c_den}")
    return choice, (c_num, c_den)


# -----------------------------------------------------------------------------
# Measuring draws
# -----------------------------------------------------------------------------
def measure(rule, c):
    misses = []
    print(f"Measuring draws: seeds {SEED_MEASURE} to {SEED_MEASURE + 5} and the top-level "
          f"draws 265 and 521, rule {rule[0]} with c = {c[0]}/{c[1]}")

    print("  Target: 13 pulses of 5 % on antenna 0, N/2 + jN/32 wide, 3N apart,")
    print("  300 LSB rms per antenna, ACQ_THRESH 0x2400, 20 draws per row")
    rng = np.random.default_rng(SEED_MEASURE)
    for n, antennas in ((256, 2), (512, 2), (256, 4), (512, 4)):
        counts = np.zeros(4, int)
        for _ in range(20):
            runs, alone = dc_runs(rng, n, antennas, 300.0, 0.05, "pulse", (0x2400,))
            runs = runs[0x2400]
            counts += [len(runs), sum(not s.rejects(r, "share") for s, r in runs),
                       sum(not s.rejects(r, rule) for s, r in runs), len(alone.runs(0x2400))]
        if counts[2]:
            misses.append(f"target N {n} {antennas} antennas")
        print(f"    N {n:4d} {antennas} antennas: {counts[0]} DC runs, kept by the share "
              f"{counts[1]}, kept by the rule {counts[2]}, runs on noise alone {counts[3]}")

    print("  Top-level target draws (noise of pulse_stimulus, seed N + 9, antenna 1,")
    print("  offset 0.040 - 0.030j of full scale), runs kept by the share / the rule")
    for n in (256, 512):
        search, alone, runs = top_target(n)
        for ta in (0x2400, 0x3333):
            if any(not search.rejects(r, rule) for _, r in runs[ta]):
                misses.append(f"top-level draw N {n} 0x{ta:04X}")
            print(f"    N {n:4d} 0x{ta:04X}: {len(runs[ta])} DC runs, "
                  f"{sum(not search.rejects(r, 'share') for _, r in runs[ta])} / "
                  f"{sum(not search.rejects(r, rule) for _, r in runs[ta])}, "
                  f"runs on noise alone {len(alone.runs(ta))}")

    print("  DC changes of the choosing cases, fresh draws, runs kept (share / rule)")
    rng = np.random.default_rng(SEED_MEASURE + 1)
    tally = {ta: [0, 0, 0] for ta in THRESHOLDS}
    for case in DC_CASES:
        runs, _ = dc_runs(rng, *case[1:], case[0], THRESHOLDS)
        for ta in THRESHOLDS:
            tally[ta][0] += len(runs[ta])
            tally[ta][1] += sum(not s.rejects(r, "share") for s, r in runs[ta])
            tally[ta][2] += sum(not s.rejects(r, rule) for s, r in runs[ta])
    for ta, (total, old, new) in tally.items():
        if new:
            misses.append(f"DC changes 0x{ta:04X}")
        print(f"    ACQ_THRESH 0x{ta:04X}: {total:5d} runs, {old:4d} / {new:4d}")

    print("  Preambles rejected (share / rule) and without a run, per ACQ_THRESH")
    pre = collect_preambles(SEED_MEASURE + 2, ("own", "common", "carrier", "step"),
                            (0x22A6, 0x4000, 0x8000))
    for kind in ("own", "common", "carrier", "step"):
        for ta in (0x22A6, 0x4000, 0x8000):
            sel = [(s, r) for k, t, s, r in pre if k == kind and t == ta]
            none = sum(r is None for _, r in sel)
            old = sum(s.rejects(r, "share") for s, r in sel if r is not None)
            new = sum(s.rejects(r, rule) for s, r in sel if r is not None)
            if new > old:
                misses.append(f"{kind} preambles 0x{ta:04X}")
            print(f"    {kind:<8} 0x{ta:04X}: {len(sel):5d} preambles, {old:4d} / {new:4d}, "
                  f"{none} without a run")

    print("  Coherent antennas, N 256 and 512, by antennas (share / rule) at 0x4000")
    rng = np.random.default_rng(SEED_MEASURE + 3)
    for n in (256, 512):
        for a in (2, 3, 4):
            old = new = total = 0
            for l, snr, cfo in [(l, snr, cfo) for l in (8, n // 8, n // 4) for snr in (5, 10, 30)
                                for cfo in (-0.9, -0.45, 0.0, 0.3, 0.9)]:
                x, t0s = preamble_stream(rng, n, l, a, snr, cfo, "common", 0.0)
                search = Search(*remove(x, n), n)
                for run in preamble_runs(search, n, l, t0s, 0x4000):
                    if run is not None:
                        total += 1
                        old += search.rejects(run, "share")
                        new += search.rejects(run, rule)
            if new > old:
                misses.append(f"coherent N {n} {a} antennas")
            print(f"    N {n:4d} {a} antennas: {total} preambles, {old} / {new}")

    print("  Relock after a DC step in lock, K 1, first preamble after the restart")
    rng = np.random.default_rng(SEED_MEASURE + 4)
    for size in (4.0, 8.0, 16.0, 32.0):
        old = new = none = total = 0
        for n in (256, 1024):
            for antennas in (1, 2):
                for snr in (5, 30):
                    for _ in range(8):
                        search, t0s, l = relock_case(rng, n, antennas, snr, size)
                        run = preamble_runs(search, n, l, t0s[:1], 0x4000)[0]
                        total += 1
                        if run is None:
                            none += 1
                            continue
                        old += search.rejects(run, "share")
                        new += search.rejects(run, rule)
        if new > old:
            misses.append(f"relock {size:g} rms")
        print(f"    step {size:4.0f} rms: {total} relocks, rejected {old} / {new}, "
              f"{none} without a run")

    print("  N changes in search, first preamble after the hold (share / rule)")
    rng = np.random.default_rng(SEED_MEASURE + 5)
    for n_old, n in ((1024, 256), (256, 1024), (512, 256)):
        old = new = none = total = 0
        for antennas in (1, 2):
            for snr in (5, 30):
                for _ in range(6):
                    search, t0s, l = n_change_case(rng, n_old, n, antennas, snr)
                    run = preamble_runs(search, n, l, t0s[:1], 0x4000)[0]
                    total += 1
                    if run is None:
                        none += 1
                        continue
                    old += search.rejects(run, "share")
                    new += search.rejects(run, rule)
        if new > old:
            misses.append(f"N {n_old} to {n}")
        print(f"    N {n_old} to {n}: {total} preambles, {old} / {new}, {none} without a run")
    print("  C4: " + ("pass" if not misses else "fail in " + ", ".join(misses)))


if __name__ == "__main__":
    print(CRITERIA)
    chosen_rule, chosen_c = choose()
    measure(chosen_rule, chosen_c)
