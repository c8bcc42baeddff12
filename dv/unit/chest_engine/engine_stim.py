# =============================================================================
# engine_stim.py : player words and output checks of the engine harness
# =============================================================================

import pathlib

import numpy as np

from vzmodel import chest_engine as model

# player word
VALID = 1
FIRST = 2
ABANDON = 4
RESET = 8
WAIT_IDLE = 16
WAIT_SLOT = 32
LOG2M_LSB = 6
INVERSE = 1 << 10
FIXED = 1 << 11
I_LSB = 12
Q_LSB = 28

# capture columns
COLUMNS = ("cycle", "rst_n", "slot", "busy", "first", "abandon", "valid", "res_first",
           "res_last", "ant", "i", "q", "sat", "done", "exp", "sat_count")

PIPELINE = model.PIPELINE


def disk(rng, ants, size, radius):
    """Integer inputs uniform in a disk of the given radius."""
    r = radius * np.sqrt(rng.uniform(size=(ants, size)))
    x = r * np.exp(2j * np.pi * rng.uniform(size=(ants, size)))
    return np.trunc(x.real) + 1j * np.trunc(x.imag)


class Stimulus:
    """Player words, the passes they hold and the model's results."""

    def __init__(self, ants, lmax):
        self.ants = ants
        self.lmax = lmax
        self.words = []
        self.passes = []

    @property
    def sizes(self):
        return range(model.LOG2_MMIN, self.lmax)

    def reset(self, count=3):
        self.words += [RESET] * count

    def idle(self, count=1):
        self.words += [0] * count

    def abandon(self, after=0):
        self.words += [0] * after + [ABANDON]

    def transform(self, x, m, inverse=False, fixed=False, wait="idle", items=None):
        """Input words of one pass, antennas beyond x's rows at zero.

        wait holds the first item until the engine is idle ("idle") or at slot
        0 ("slot"), or not at all (None, back to back). items cuts the input
        short, for a pass to be abandoned or reset right after.
        """
        size = 1 << m
        full = np.zeros((self.ants, size), dtype=complex)
        full[: x.shape[0]] = x
        control = VALID | (m << LOG2M_LSB) | (INVERSE if inverse else 0) | (FIXED if fixed else 0)
        re = np.real(full).astype(np.int64) & 0xFFFF
        im = np.imag(full).astype(np.int64) & 0xFFFF
        start = len(self.words)
        for item in range(size * self.ants if items is None else items):
            g, a = divmod(item, self.ants)
            self.words.append(control | (int(re[a, g]) << I_LSB) | (int(im[a, g]) << Q_LSB))
        self.words[start] |= FIRST | {"idle": WAIT_IDLE, "slot": WAIT_SLOT, None: 0}[wait]
        out = model.transform(full, m, inverse, fixed)
        self.passes.append({"m": m, "inverse": inverse, "fixed": fixed, "x": full, "out": out})
        return out

    def drain(self):
        self.words += [WAIT_IDLE] + [0] * 8

    def write(self, folder):
        with open(pathlib.Path(folder) / "stim.hex", "w") as f:
            for word in self.words:
                f.write(f"{word:011x}\n")
        return len(self.words)


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------


def read_capture(path):
    rows = np.loadtxt(path, dtype=np.int64, ndmin=2)
    return {name: rows[:, i] for i, name in enumerate(COLUMNS)}


def level_at(cap, name, cycle):
    """Value of a signal that is captured at each of its changes."""
    at = np.searchsorted(cap["cycle"], cycle, side="right") - 1
    return int(cap[name][at]) if at >= 0 else 0


class Report:
    def __init__(self, log):
        self.log = log
        self.errors = []
        self.dropped = 0

    def error(self, text):
        if len(self.errors) < 20:
            self.log.error(text)
        self.errors.append(text)


def check(stim, cap, log):
    """Every output item, done pulse and busy edge against the model and the latency.

    Returns the report and the largest error against NumPy over its bound.
    """
    report = Report(log)
    ants = stim.ants
    cycle = cap["cycle"]
    firsts = cycle[cap["first"] == 1]
    abandons = cycle[cap["abandon"] == 1]
    stops = np.sort(np.concatenate([abandons, cycle[cap["rst_n"] == 0]]))
    if firsts.size != len(stim.passes):
        report.error(f"{firsts.size} passes started, {len(stim.passes)} in the stimulus")
        return report, 0.0

    # schedule of every pass
    expect = {}
    due = []
    stop_of = []
    for number, (c0, rec) in enumerate(zip(firsts, stim.passes)):
        if level_at(cap, "slot", c0) != 0:
            report.error(f"pass {number} started at cycle {c0} in slot {level_at(cap, 'slot', c0)}")
        m = rec["m"]
        size = 1 << m
        later = stops[stops >= c0]
        stop = int(later[0]) if later.size else None
        for q in range(size):
            for a in range(ants):
                at = int(c0) + (size - 1 + q) * ants + a + PIPELINE[ants][m]
                # an item present in the abandon cycle itself may leave or not
                if stop is None or at < stop:
                    expect[at] = (number, q, a, True)
                elif at == stop and stop in abandons:
                    expect[at] = (number, q, a, False)
        due.append(int(c0) + (2 * size - 1) * ants + PIPELINE[ants][m])
        stop_of.append(stop if stop is not None and stop <= due[-1] else None)

    report.dropped = sum(stop is not None for stop in stop_of)

    # items against the model
    got = [np.full((ants, 1 << rec["m"]), np.nan, dtype=complex) for rec in stim.passes]
    for row in np.nonzero(cap["valid"] == 1)[0]:
        at = int(cycle[row])
        if at not in expect:
            report.error(f"item at cycle {at} where none is due")
            continue
        number, q, a, _ = expect.pop(at)
        out = stim.passes[number]["out"]
        size = 1 << stim.passes[number]["m"]
        seen = (int(cap["ant"][row]), int(cap["i"][row]), int(cap["q"][row]),
                int(cap["sat"][row]), int(cap["res_first"][row]), int(cap["res_last"][row]))
        want = (a, int(out["re"][a, q]), int(out["im"][a, q]), int(out["sat"][a, q]),
                int(q == 0 and a == 0), int(q == size - 1 and a == ants - 1))
        if seen != want:
            report.error(f"pass {number} position {q} antenna {a}: (ant, i, q, sat, first, "
                         f"last) {seen}, model {want}")
        got[number][a, q] = seen[1] + 1j * seen[2]
    missing = sorted(at for at, item in expect.items() if item[3])
    if missing:
        number, q, a, _ = expect[missing[0]]
        report.error(f"{len(missing)} items missing, the first of pass {number} position {q} "
                     f"antenna {a} at cycle {missing[0]}")

    # complete passes without saturation against NumPy
    worst = 0.0
    for number, rec in enumerate(stim.passes):
        if stop_of[number] is not None or rec["out"]["sat_count"]:
            continue
        ref = model.reference(rec["x"], rec["m"], rec["inverse"], rec["fixed"])
        ratio = np.nanmax(np.abs(got[number] - ref)) / model.error_bound(rec["m"], rec["fixed"])
        worst = max(worst, ratio)
        if ratio > 1:
            report.error(f"pass {number}: error {ratio:.2f} times the bound against NumPy")

    # done pulses, exponent and saturation count
    pending = {at: number for number, at in enumerate(due) if stop_of[number] is None}
    for row in np.nonzero(cap["done"] == 1)[0]:
        at = int(cycle[row])
        if at not in pending:
            report.error(f"res_done at cycle {at} where none is due")
            continue
        out = stim.passes[pending.pop(at)]["out"]
        seen = (int(cap["exp"][row]), int(cap["sat_count"][row]))
        if seen != (out["b"], out["sat_count"]):
            report.error(f"res_done at cycle {at}: (exp, sat count) {seen}, model "
                         f"{(out['b'], out['sat_count'])}")
    for at, number in pending.items():
        report.error(f"res_done of pass {number} missing at cycle {at}")

    # busy edges
    for number, c0 in enumerate(firsts):
        if stop_of[number] is None or stop_of[number] > c0 + 1:
            if not level_at(cap, "busy", c0 + 1):
                report.error(f"eng_busy low in the cycle after the first item of pass {number}")
        end = stop_of[number] if stop_of[number] is not None else due[number]
        flight = [n for n, c in enumerate(firsts) if n != number and c <= end < due[n]
                  and (stop_of[n] is None or stop_of[n] > end)]
        if not flight and level_at(cap, "busy", end + 1):
            report.error(f"eng_busy high in the cycle after the end of pass {number} at {end}")
    for ca in abandons:
        if level_at(cap, "busy", ca + 1):
            report.error(f"eng_busy high in the cycle after the abandon at {ca}")

    # exponent and count kept from the last res_done until the next
    done_rows = np.nonzero(cap["done"] == 1)[0]
    for ca in abandons:
        before = done_rows[cycle[done_rows] < ca]
        after = done_rows[cycle[done_rows] > ca]
        last = after[0] if after.size else cycle.size
        if not before.size or np.any(cap["rst_n"][before[-1]:last] == 0):
            continue
        for name in ("exp", "sat_count"):
            if np.any(cap[name][before[-1]:last] != cap[name][before[-1]]):
                report.error(f"res_{name} changed after the abandon at {ca} without a res_done")
    return report, worst
