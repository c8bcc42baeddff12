# =============================================================================
# chest_dft.py : bit-exact model of the DFT-domain estimate sets
# =============================================================================

import numpy as np

from . import chest_engine as engine
from .chest import sincos
from .fft import bitrev

M32 = (1 << 32) - 1
DC_WEIGHTS = (-10923, 43691, 43691, -10923)
E_SET_W = 6


def _sat16(value):
    return np.clip(value, -32768, 32767)


def rot(wi, wq, theta, db=0):
    """Aligned value of the estimator: rotation by a 32-bit phase, shift by db."""
    theta = np.asarray(theta, dtype=np.int64) & M32
    c, s = sincos(((theta + (1 << 21)) >> 22) & 1023)
    sh = 16 - np.asarray(db, dtype=np.int64)
    re = wi * c - wq * s
    im = wi * s + wq * c
    return _sat16((re + (1 << (sh - 1))) >> sh), _sat16((im + (1 << (sh - 1))) >> sh)


def signed32(value):
    value &= M32
    return value - (1 << 32) if value >> 31 else value


# -----------------------------------------------------------------------------
# Grid indices
# -----------------------------------------------------------------------------


def grid_points(size):
    """Indices of the used grid points and their grid point over G."""
    high = 13 * size // 32
    index = np.concatenate([np.arange(1, high + 1), np.arange(size - high, size)])
    return index, np.where(index <= high, index, index - size)


def window(n, r_ref, offset, spread, pre, post):
    """First and last kept delay, from the rounded delay of the slope."""
    log2n = n.bit_length() - 1
    delta = -((signed32(r_ref) + (1 << (31 - log2n))) >> (32 - log2n))
    return offset - delta - pre, offset - delta + spread + post


# -----------------------------------------------------------------------------
# Set computation
# -----------------------------------------------------------------------------


def fill(ui, uq, size):
    """DC from the cubic rule at 0 and the guard line across the wrap, in place."""
    high = 13 * size // 32
    gap = 3 * size // 16
    taps = [size - 2, size - 1, 1, 2]
    for part in (ui, uq):
        acc = sum(w * part[:, t] for w, t in zip(DC_WEIGHTS, taps))
        part[:, 0] = _sat16((acc + (1 << 15)) >> 16)
        low = part[:, high].copy()
        step = part[:, size - high] - low
        for j in range(1, gap):
            weight = ((1 << 17) * j + gap) // (2 * gap)
            part[:, high + j] = low + ((weight * step + (1 << 15)) >> 16)


def inverse_input(n, spacing, captured, r_ref):
    """Slope-removed and filled grid (antennas, M), the inverse pass's input."""
    size = n // spacing
    index, point = grid_points(size)
    ci = np.real(captured).astype(np.int64)
    cq = np.imag(captured).astype(np.int64)
    ui = np.zeros_like(ci)
    uq = np.zeros_like(cq)
    theta = (-(point * spacing) * r_ref) & M32
    ui[:, index], uq[:, index] = rot(ci[:, index], cq[:, index], theta[None, :])
    fill(ui, uq, size)
    return ui + 1j * uq


def forward_inputs(n, spacing, response, first, last):
    """Turned taps of every residue from the impulse response in tap order.

    Returns the inputs (residues, antennas, M) and the bit length b.
    """
    size = n // spacing
    log2n = n.bit_length() - 1
    vi = np.real(response).astype(np.int64)
    vq = np.imag(response).astype(np.int64)
    delays = np.arange(first, last + 1)
    kept = delays % size
    b = engine.bitlength_max(vi[:, kept], vq[:, kept])
    if b <= 14:
        ti, tq = vi[:, kept] << (14 - b), vq[:, kept] << (14 - b)
    else:
        rnd = 1 << (b - 15)
        ti, tq = (vi[:, kept] + rnd) >> (b - 14), (vq[:, kept] + rnd) >> (b - 14)
    out = np.zeros((spacing,) + response.shape, dtype=complex)
    for residue in range(spacing):
        turn = (-residue * delays * (1 << (32 - log2n))) & M32
        xi, xq = rot(ti, tq, turn[None, :])
        out[residue][:, kept] = xi + 1j * xq
    return out, b


def compute_set(n, spacing, captured, r_ref, bexp_ref, offset, spread, pre, post, noisi=False):
    """One estimate set from the captured grid.

    captured is a complex integer array (antennas, M) holding the 16-bit grid
    value of each used grid point at its index (others ignored). Returns a
    dict with refused (and why), and for a set that is not refused the words
    q (antennas, N) in natural subcarrier order, e_set, b and the window.
    """
    size = n // spacing
    m = size.bit_length() - 1
    if noisi:
        return {"refused": "noisi"}
    if pre + spread + post + 1 > size:
        return {"refused": "window"}

    inv = engine.transform(inverse_input(n, spacing, captured, r_ref), m, inverse=True)
    if inv["sat_count"]:
        return {"refused": "saturation"}
    response = engine.natural(inv["re"], m) + 1j * engine.natural(inv["im"], m)

    first, last = window(n, r_ref, offset, spread, pre, post)
    inputs, b = forward_inputs(n, spacing, response, first, last)
    q = np.zeros((captured.shape[0], n), dtype=complex)
    bins = bitrev(np.arange(size), m)
    for residue in range(spacing):
        fwd = engine.transform(inputs[residue], m, fixed=True)
        if fwd["sat_count"]:
            return {"refused": "saturation"}
        k = (spacing * bins + residue + n // 2) % n
        q[:, k] = _sat16((fwd["re"] + 2) >> 2) + 1j * _sat16((fwd["im"] + 2) >> 2)

    e_set = bexp_ref + engine.halvings(m, True) + b - 16
    return {"refused": None, "q": q, "e_set": e_set, "b": b, "first": first, "last": last}


# -----------------------------------------------------------------------------
# Read path
# -----------------------------------------------------------------------------


def read(q, k, r_pred, p_pred, phi, p_set, e_set, bexp):
    """DFT value h of the items at subcarriers k (one word per item)."""
    k = np.asarray(k, dtype=np.int64)
    theta = (k * r_pred + p_pred + phi - p_set) & M32
    db = max(-15, min(15, e_set - bexp))
    return rot(np.real(q).astype(np.int64), np.imag(q).astype(np.int64), theta, db)


def use_dft(k, n, edge):
    """Data items of a selected symbol that take the DFT value."""
    return np.abs(np.asarray(k)) <= 13 * n // 32 - edge


# -----------------------------------------------------------------------------
# Snapshots, records, swap and selection
# -----------------------------------------------------------------------------
FLAG_NOISI = 0
FLAG_ABORT = 2
FLAG_LOCK_FIRST = 5
FLAG_TRAIN = 6
SEQ_MASK = 0xFFFF
EVENTS = ("publish", "refuse", "skip", "abandon")
SLACK_MAX = 48


def set_time(n, spacing, num_ant, preamble, slack):
    """Cycles from the snapshot's fft_sos to the set's last write."""
    size = n // spacing
    pipe = engine.PIPELINE[num_ant][size.bit_length() - 1]
    capture = (29 * n) // 8 + (106 if preamble else 0)
    return capture + num_ant * (3 * size + n - 2) + 2 * pipe + slack


class DftPath:
    """DFT path of the estimator from one fft_sos to the next.

    The caller gives each symbol's start cycle, the estimator's Ppost and
    rho_P before the symbol and its result. A set counts as complete at the
    spec's bound on the set time with the set path's own pipelines at their
    largest. A symbol start that falls within that allowance is reported as
    ambiguous, and a test should not depend on it.
    """

    def __init__(self, num_ant=4):
        self.num_ant = num_ant
        self.reset()

    def reset(self):
        self.front = None
        self.back = None
        self.engine = None
        self.phi = 0
        self.seq_last = None
        self.pre_nd = None
        self.counts = dict.fromkeys(EVENTS, 0)

    def _event(self, events, name):
        events.append(name)
        self.counts[name] += 1

    def _abandon(self, events, keep=lambda record: False):
        for slot in ("engine", "back"):
            record = getattr(self, slot)
            if record is not None and not keep(record):
                setattr(self, slot, None)
                self._event(events, "abandon")

    def symbol(self, desc, now, p_post, p_rate, out, regs):
        """One symbol start. desc holds sym, n_code, d_code, k, l, flags, seq, tag,
        bexp, interp, spread and woff, out the estimator's result and regs the
        sampled (pre, post, edge). Returns the symbol's flag, the front record
        it reads, its events and whether a completion was ambiguous.
        """
        events = []
        flags = desc["flags"]
        pre = desc["sym"] == 0
        abort = bool((flags >> FLAG_ABORT) & 1)
        train = bool((flags >> FLAG_TRAIN) & 1) and not pre
        nd = (desc["n_code"], desc["d_code"])
        seq = desc["seq"] & SEQ_MASK
        breaks = (self.seq_last is None or seq != (self.seq_last + 1) & SEQ_MASK
                  or bool((flags >> FLAG_LOCK_FIRST) & 1))
        self.seq_last = seq

        # completion of the set in the engine
        ambiguous = False
        if self.engine is not None:
            record = self.engine
            ambiguous = record["start"] + record["least"] <= now < record["done_at"]
            if now >= record["done_at"]:
                self.engine = None
                if record["refused"]:
                    self._event(events, "refuse")
                else:
                    self.back = record

        # voids and the lock phase scale
        if breaks:
            self.front = None
            self._abandon(events)
            self.phi = 0
        if not desc["interp"]:
            self.front = None
            self._abandon(events)
        if pre and not abort:
            if self.front is not None and self.front["nd"] != nd:
                self.front = None
            self._abandon(events, keep=lambda record: record["nd"] == nd)
            if not breaks:
                self.phi = (self.phi + p_post + p_rate) & M32
            self.pre_nd = nd
        elif pre:
            self.pre_nd = None

        # swap
        if self.back is not None:
            self.front, self.back = self.back, None
            self._event(events, "publish")

        # snapshot
        j = desc["sym"]
        if pre:
            snapshot = not abort
        else:
            snapshot = (j % 4 == 0 and 4 <= j <= desc["k"] - 3 and not abort and not train
                        and nd == self.pre_nd)
        busy_data = False
        if desc["interp"] and snapshot:
            if self.engine is not None:
                self._event(events, "skip")
                busy_data = not pre
            else:
                self._take(desc, now, out, regs, events)

        # read-path selection
        flag = (not pre and bool(desc["interp"]) and nd == self.pre_nd and not train
                and self.front is not None and self.front["nd"] == nd)
        return {"flag": flag, "front": self.front if flag else None, "events": events,
                "ambiguous": ambiguous, "busy_data": busy_data}

    def _take(self, desc, now, out, regs, events):
        pre_margin, post_margin, edge = regs
        pre = desc["sym"] == 0
        n = 256 << desc["n_code"]
        spacing = 2 << desc["d_code"]
        size = n // spacing
        spread = desc["spread"]
        if (desc["flags"] >> FLAG_NOISI) & 1 or pre_margin + spread + post_margin + 1 > size:
            self._event(events, "refuse")
            return
        r_ref = out["r_zero"] if pre else out["r_pred"]
        p_set = self.phi if pre else (out["p_pred"] + self.phi) & M32
        bexp = ((int(desc["bexp"]) + 32) % 64) - 32

        # grid rows from -Ku to Ku, subcarrier 0 included
        ku = 13 * n // 32
        grid = np.arange(-ku, ku + 1, spacing)
        values = np.asarray(out["grid_i"]) + 1j * np.asarray(out["grid_q"])
        captured = np.zeros((values.shape[1], size), dtype=complex)
        keep = grid != 0
        captured[:, (grid[keep] // spacing) % size] = values[keep].T

        result = compute_set(n, spacing, captured, r_ref, bexp, desc["l"] - desc["woff"],
                             spread, pre_margin, post_margin)
        self.engine = dict(result, nd=(desc["n_code"], desc["d_code"]), tag=desc["tag"],
                           seq=desc["seq"], p_set=p_set, edge=edge, start=now,
                           refused=result["refused"] is not None,
                           least=set_time(n, spacing, self.num_ant, pre, 0),
                           done_at=now + set_time(n, spacing, self.num_ant, pre, SLACK_MAX))
