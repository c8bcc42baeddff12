# =============================================================================
# fft_stim.py : stimulus files and output checks for the FFT harness
# =============================================================================

import math
import pathlib

import numpy as np

from vzmodel import fft as model
from vzmodel import layout

# Descriptor layout
DESC_W = layout.DESC_W
DESC_FLAG_LSB = model.DESC_FLAG_LSB
DESC_BEXP_LSB = model.DESC_BEXP_LSB
FLAG_FFT_SAT = model.FLAG_FFT_SAT
FLAG_ABORT = model.FLAG_ABORT

# Player word: control bits, then {I, Q} of each antenna from SAMPLE_LSB up
PUSH = 1
VALID = 2
SOS = 4
RESET = 8
ABORT = 16
SAMPLE_LSB = 5

# Cycles from an input push to the same push reaching the FFT output side
# (latency in the specification), per LOG2_NMAX.
def output_delay(lmax):
    return 3 * lmax + 50


class Stimulus:
    """Frame-level stimulus for the harness player and the expected output."""

    def __init__(self, ants, lmax, rng):
        self.ants = ants
        self.lmax = lmax
        self.rng = rng
        self.frames = []
        self.descs = []
        self.symbols = []

    # -- building ------------------------------------------------------------
    def bubbles(self, count, abort=False):
        """Bubble frames; abort keeps FLAG_ABORT on win_desc as after an abort."""
        self.frames += [PUSH | (ABORT if abort else 0)] * count

    def holds(self, count):
        self.frames += [0] * count

    def reset(self, count=2):
        self.frames += [RESET] * count

    def symbol(self, x, n, hold_prob=0.0, hold_max=3, sat_flag_in=False,
               abort_in=None, abort_at=None):
        """Append one window of 2^n groups; x has shape (ants, 2^n).

        abort_in forces FLAG_ABORT of the descriptor at win_sos (None leaves
        the random value). abort_at is the first group of a loss-of-lock
        completion: from there on the groups are zero, pushed one per frame,
        and win_desc carries FLAG_ABORT."""
        size = 2 ** n
        assert x.shape == (self.ants, size)
        if abort_at is not None:
            assert 0 < abort_at < size
            x = x.copy()
            x[:, abort_at:] = 0
        desc = 0
        for lsb in range(0, DESC_W, 32):
            desc |= int(self.rng.integers(0, 2 ** 32)) << lsb
        desc &= (1 << DESC_W) - 1
        desc = layout.field_set(desc, "n_code", n - model.LOG2_NMIN)
        desc = layout.field_set(desc, "bexp", 0)
        if sat_flag_in:
            desc |= 1 << (DESC_FLAG_LSB + FLAG_FFT_SAT)
        else:
            desc &= ~(1 << (DESC_FLAG_LSB + FLAG_FFT_SAT))
        if abort_in is not None:
            desc &= ~(1 << (DESC_FLAG_LSB + FLAG_ABORT))
            desc |= int(abort_in) << (DESC_FLAG_LSB + FLAG_ABORT)
        self.descs.append(desc)
        re = np.real(x).astype(np.int64) & 0xFFFF
        im = np.imag(x).astype(np.int64) & 0xFFFF
        first = None
        aborted = abort_at is not None
        for g in range(size):
            in_abort = aborted and g >= abort_at
            if g > 0 and not in_abort and hold_prob > 0 and self.rng.random() < hold_prob:
                self.holds(int(self.rng.integers(1, hold_max + 1)))
            word = PUSH | VALID | (SOS if g == 0 else 0) | (ABORT if in_abort else 0)
            for a in range(self.ants):
                word |= ((int(re[a, g]) << 16) | int(im[a, g])) << (SAMPLE_LSB + 32 * a)
            if first is None:
                first = len(self.frames)
            self.frames.append(word)
        self.symbols.append({"n": n, "x": x, "desc": desc, "frame": first,
                             "sat_in": sat_flag_in, "abort_at": abort_at})

    def fragment(self, x):
        """Valid groups without a start of symbol, as left by a cut window."""
        re = np.real(x).astype(np.int64) & 0xFFFF
        im = np.imag(x).astype(np.int64) & 0xFFFF
        for g in range(x.shape[1]):
            word = PUSH | VALID
            for a in range(self.ants):
                word |= ((int(re[a, g]) << 16) | int(im[a, g])) << (SAMPLE_LSB + 32 * a)
            self.frames.append(word)

    def drain(self):
        self.bubbles(2 * 2 ** self.lmax + 64)

    # -- files ---------------------------------------------------------------
    def write(self, folder):
        folder = pathlib.Path(folder)
        digits = (SAMPLE_LSB + 32 * self.ants + 3) // 4
        with open(folder / "stim.hex", "w") as f:
            for word in self.frames:
                f.write(f"{word:0{digits}x}\n")
        with open(folder / "desc.hex", "w") as f:
            for desc in self.descs or [0]:
                f.write(f"{desc:0{(DESC_W + 3) // 4}x}\n")
        return len(self.frames)

    # -- expected ------------------------------------------------------------
    def expected(self):
        """Symbols expected at the output, with their item cycles."""
        out = []
        resets = [i for i, w in enumerate(self.frames) if w & RESET]
        push_frames = []
        last_reset = -1
        # push frame list restarts after every reset
        segments = {}
        for i, w in enumerate(self.frames):
            if w & RESET:
                last_reset = i
                segments[last_reset] = []
            elif w & PUSH:
                segments.setdefault(last_reset, []).append(i)
        delay = 2 * 2 ** self.lmax - 1
        for sym in self.symbols:
            seg = max([r for r in segments if r < sym["frame"]], default=-1)
            pushes = segments[seg]
            p0 = pushes.index(sym["frame"])
            size = 2 ** sym["n"]
            if p0 + delay + size - 1 >= len(pushes):
                continue
            later = [r for r in resets if r > sym["frame"]]
            cycles = [4 * pushes[p0 + delay + j] + output_delay(self.lmax)
                      for j in range(size)]
            if later and cycles[-1] >= 4 * later[0]:
                continue
            res = model.fft_symbol(sym["x"], sym["n"])
            # win_desc on each pushed group of the window
            window = [sym["desc"]]
            for g in range(1, size):
                word = self.frames[pushes[p0 + g]]
                assert word & VALID, "bubble inside a window"
                flag = 1 << (DESC_FLAG_LSB + FLAG_ABORT) if word & ABORT else 0
                window.append(sym["desc"] | flag)
            desc = model.output_descriptor(window, res["bexp"], res["sat"])
            out.append({"sym": sym, "res": res, "desc": desc, "cycles": cycles})
        return out


def read_capture(path):
    items = []
    strays = []
    with open(path) as f:
        for line in f:
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "X":
                strays.append(line.strip())
                continue
            items.append((int(parts[0]), int(parts[1]), int(parts[2]), int(parts[3]),
                          int(parts[4]), int(parts[5]), int(parts[6]), int(parts[7]),
                          int(parts[8], 16)))
    return items, strays


def check(stim, items, strays, log, check_bound=True):
    """Compares captured items against the model; returns summary numbers."""
    assert not strays, f"sos, eos or sat without an item: {strays[:3]}"
    expected = stim.expected()
    ants = stim.ants
    pos = 0
    worst = 0.0
    sat_symbols = 0
    for index, exp in enumerate(expected):
        n = exp["sym"]["n"]
        size = 2 ** n
        count = size * ants
        got = items[pos:pos + count]
        assert len(got) == count, f"symbol {index}: {len(got)} items of {count}"
        pos += count
        arr = np.array([g[:8] for g in got], dtype=np.int64)
        cyc, sos, eos, sc, ant, mi, mq, sat = arr.T
        want_sc = np.repeat(np.arange(-size // 2, size // 2), ants)
        want_ant = np.tile(np.arange(ants), size)
        assert np.array_equal(sc, want_sc), f"symbol {index}: subcarrier order"
        assert np.array_equal(ant, want_ant), f"symbol {index}: antenna order"
        assert sos[0] == 1 and not sos[1:].any(), f"symbol {index}: sos"
        assert eos[-1] == 1 and not eos[:-1].any(), f"symbol {index}: eos"
        want_cyc = (np.array(exp["cycles"])[:, None] + np.arange(ants)[None, :]).ravel()
        assert np.array_equal(cyc, want_cyc), (
            f"symbol {index}: item cycles, first {cyc[0]} expected {want_cyc[0]}")
        desc = got[0][8]
        assert desc == exp["desc"], (
            f"symbol {index}: descriptor {desc:0{(DESC_W + 3) // 4}x} "
            f"expected {exp['desc']:0{(DESC_W + 3) // 4}x}")
        res = exp["res"]
        assert sat[0] == int(res["sat"]) and not sat[1:].any(), f"symbol {index}: sat pulse"
        sat_symbols += int(res["sat"])
        mant = (mi + 1j * mq).reshape(size, ants).T
        if not np.array_equal(mant, res["mant"]):
            bad = np.argwhere(mant != res["mant"])
            a, k = bad[0]
            raise AssertionError(
                f"symbol {index} (N={size}): {len(bad)} mantissas differ, first ant {a} "
                f"sc {k - size // 2}: {mant[a, k]} expected {res['mant'][a, k]}")
        if check_bound and not res["sat"]:
            ref = model.reference(exp["sym"]["x"])
            err = np.abs(mant * 2.0 ** res["bexp"] - ref).max()
            bound = model.error_bound(n, res["bexp"])
            assert err <= bound, f"symbol {index}: error {err} above bound {bound}"
            worst = max(worst, err / bound)
    assert pos == len(items), f"{len(items) - pos} items after the last expected symbol"
    log.info("%d symbols checked, %d saturated, worst error %.3f of the bound",
             len(expected), sat_symbols, worst)
    return len(expected), sat_symbols, worst


# -----------------------------------------------------------------------------
# Sample sources
# -----------------------------------------------------------------------------
def gauss(rng, ants, size, rms):
    x = rng.normal(0, rms, (ants, size)) + 1j * rng.normal(0, rms, (ants, size))
    return _int16(x)


def disk(rng, ants, size, radius=32767):
    r = radius * np.sqrt(rng.random((ants, size)))
    phi = rng.uniform(0, 2 * math.pi, (ants, size))
    return _int16(r * np.exp(1j * phi), trunc=True)


def tone(rng, ants, size, amplitude=32767):
    n = np.arange(size)
    rows = []
    for _ in range(ants):
        k = int(rng.integers(0, size))
        ph = rng.uniform(0, 2 * math.pi)
        rows.append(amplitude * np.exp(1j * (2 * math.pi * k * n / size + ph)))
    return _int16(np.array(rows))


def overload(rng, ants, size):
    return 32767 * (rng.choice([-1, 1], (ants, size)) + 1j * rng.choice([-1, 1], (ants, size)))


def _int16(x, trunc=False):
    f = np.trunc if trunc else np.round
    re = np.clip(f(np.real(x)), -32768, 32767)
    im = np.clip(f(np.imag(x)), -32768, 32767)
    return re + 1j * im
