# =============================================================================
# rx_float.py : floating-point receiver chain
# =============================================================================

from dataclasses import dataclass

import numpy as np

from . import dft_float
from .chest import X_MAX
from .tx import (constellation, data_mask, pam_levels, pilot_mask,
                 preamble_mask, reference_values, subcarriers, time_scale)

# descriptor flags of an aborted, a lock's first and a tracking-only symbol
FLAG_ABORT = 2
FLAG_LOCK_FIRST = 5
FLAG_TRAIN = 6
SEQ_MASK = 0xFFFF

# -----------------------------------------------------------------------------
# Max-log soft bits
# -----------------------------------------------------------------------------


def _axis_llr(value, gain, bits):
    """Max-log LLRs of one axis, first bit most significant."""
    half = bits // 2
    table = pam_levels(bits)
    codes = np.arange(table.size)
    dist = (value[:, None] - gain[:, None] * table[None, :]) ** 2
    out = np.empty((value.size, half))
    for b in range(half):
        one = ((codes >> (half - 1 - b)) & 1).astype(bool)
        out[:, b] = (dist[:, one].min(axis=1) - dist[:, ~one].min(axis=1)) / gain
    return out


def maxlog_llr(y, g, bits):
    """LLRs (count, bits) of y = g x + noise of variance g per complex sample.

    A positive value means the bit is more likely 0.
    """
    y = np.asarray(y, dtype=complex)
    g = np.broadcast_to(np.asarray(g, dtype=float), y.shape)
    return np.concatenate([_axis_llr(y.real, g, bits), _axis_llr(y.imag, g, bits)],
                          axis=1)


def hard_bits(llr):
    return (np.asarray(llr) < 0).astype(np.int8).reshape(-1)


def slice_points(z, bits):
    """Nearest constellation point of every combined value."""
    points, _ = constellation(bits)
    return points[np.argmin(np.abs(z[:, None] - points[None, :]), axis=1)]


def evm_db(measured, reference):
    measured = np.asarray(measured)
    reference = np.asarray(reference)
    error = np.sum(np.abs(measured - reference) ** 2)
    return 10 * np.log10(error / np.sum(np.abs(reference) ** 2))


# -----------------------------------------------------------------------------
# Channel estimate grid
# -----------------------------------------------------------------------------


def weigh(products, weights):
    """Products of every antenna (rows) scaled by the antenna weights, if any."""
    if weights is None:
        return products
    return products * np.asarray(weights, dtype=float)[:, None]


def preamble_slope(k, ls, weights=None):
    """Phase slope per subcarrier from even preamble neighbours, radians."""
    pair = np.diff(k) == 2
    c = np.sum(weigh(ls[:, 1:][:, pair] * np.conj(ls[:, :-1][:, pair]), weights))
    return float(np.angle(c)) / 2


def interpolate_grid(k, grid_k, values, slope):
    """Cubic Lagrange interpolation in the frame of the timing slope.

    Grid values are rotated by -g·slope, interpolated from the two nearest
    grid points on either side of k (three on one side at a band edge) and
    rotated back by +k·slope, so that a pure delay is interpolated exactly.
    grid_k is sorted and holds no value at subcarrier 0.
    """
    flat = values * np.exp(-1j * slope * grid_k)[None, :]
    out = np.zeros((values.shape[0], k.size), dtype=complex)
    inside = (k >= grid_k[0]) & (k <= grid_k[-1])
    kv = k[inside].astype(float)
    right = np.searchsorted(grid_k, kv)
    first = np.clip(right - 2, 0, grid_k.size - 4)
    index = first[:, None] + np.arange(4)[None, :]
    nodes = grid_k[index].astype(float)
    weight = np.ones(nodes.shape)
    for i in range(4):
        for j in range(4):
            if i != j:
                weight[:, i] *= (kv - nodes[:, j]) / (nodes[:, i] - nodes[:, j])
    out[:, inside] = np.einsum("amt,mt->am", flat[:, index], weight)
    return out * np.exp(1j * slope * k)[None, :]


class EstimateGrid:
    """LS estimates on the grid of spacing D/3, interpolated at the preamble slope."""

    def __init__(self, time_shift=0):
        self.time_shift = time_shift
        self.cfg = None
        self.grid = None

    def preamble(self, cfg, spectra):
        self.cfg = cfg
        mask = preamble_mask(cfg.n)
        ls = spectra[:, mask] / reference_values(cfg.n)[mask]
        k = subcarriers(cfg.n)[mask]
        keep = k % (cfg.d // 3) == 0
        self.grid_k = k[keep]
        self.grid = ls[:, keep]
        self.slope = preamble_slope(k, ls)

    def update(self, symbol, spectra):
        cfg = self.cfg
        mask = pilot_mask(cfg, symbol)
        k = subcarriers(cfg.n)[mask]
        ls = spectra[:, mask] / reference_values(cfg.n)[mask]
        pos = np.searchsorted(self.grid_k, k)
        weight = 2.0 ** -self.time_shift
        self.grid[:, pos] += weight * (ls - self.grid[:, pos])

    def interpolate(self):
        return interpolate_grid(subcarriers(self.cfg.n), self.grid_k, self.grid, self.slope)


# -----------------------------------------------------------------------------
# Receiver
# -----------------------------------------------------------------------------


@dataclass
class FloatSymbol:
    tx: object
    spectra: np.ndarray
    estimate: np.ndarray
    y: np.ndarray
    g: np.ndarray
    llr: np.ndarray

    @property
    def combined(self):
        return self.y / self.g

    @property
    def bits(self):
        return hard_bits(self.llr)


class FloatReceiver:
    """Ideal-timing receiver on known symbol positions.

    rows holds one received row per enabled antenna, sample 0 at transmit time
    -offset. Every window starts backoff samples before the body. weights are
    the per-antenna combining weights 1/sigma^2 (equal when omitted).

    With dft (a DftWindow) and a delay spread, data items take the DFT set of
    the last snapshot, taken at the preamble and at every fourth data symbol
    up to K - 3. A set is used from its own snapshot symbol on, with no
    publishing delay.
    """

    SNAPSHOT_EVERY = 4

    def __init__(self, rows, offset=0, backoff=0, weights=None, time_shift=0, dft=None,
                 spread=None):
        self.rows = np.atleast_2d(rows)
        self.offset = offset
        self.backoff = backoff
        self.weights = (np.ones(self.rows.shape[0]) if weights is None
                        else np.asarray(weights, dtype=float))
        self.grid = EstimateGrid(time_shift)
        self.dft = dft
        self.spread = spread
        self.dft_set = None

    def spectra(self, sym, shift=0):
        start = sym.body_start + self.offset - self.backoff + shift
        n = sym.cfg.n
        window = self.rows[:, start: start + n]
        if window.shape[1] != n:
            raise ValueError(f"window of symbol {sym.frame}.{sym.index} runs past the input")
        return np.fft.fftshift(np.fft.fft(window, axis=1), axes=1) / time_scale(n)

    def snapshot(self, cubic):
        """DFT set of the current grid, None when its window is refused."""
        grid = self.grid
        n = grid.cfg.n
        self.dft_set = dft_float.dft_set(n, grid.cfg.d // 3, grid.grid_k, grid.grid, grid.slope,
                                         cubic[:, n // 2], self.backoff, self.spread,
                                         self.dft.pre, self.dft.post)

    def run(self, symbols, shifts=None):
        """Float results of every data symbol after the first preamble."""
        out = []
        for number, sym in enumerate(symbols):
            shift = 0 if shifts is None else shifts[number]
            try:
                spectra = self.spectra(sym, shift)
            except ValueError:
                break
            if sym.is_preamble:
                self.grid.preamble(sym.cfg, spectra)
                if self.dft is not None:
                    self.snapshot(self.grid.interpolate())
                continue
            if self.grid.grid is None:
                continue
            self.grid.update(sym.index, spectra)
            estimate = self.grid.interpolate()
            if self.dft is not None:
                if sym.index % self.SNAPSHOT_EVERY == 0 and sym.index <= sym.cfg.k - 3:
                    self.snapshot(estimate)
                if self.dft_set is not None:
                    estimate = dft_float.merge(sym.cfg.n, self.dft_set, estimate, self.dft.edge)
            mask = data_mask(sym.cfg, sym.index)
            h = estimate[:, mask]
            r = spectra[:, mask]
            w = self.weights[:, None]
            y = np.sum(w * np.conj(h) * r, axis=0)
            g = np.sum(w * np.abs(h) ** 2, axis=0)
            llr = maxlog_llr(y, g, sym.cfg.bits)
            out.append(FloatSymbol(sym, spectra, estimate, y, g, llr))
        return out


class TrackingGrid:
    """Estimate grid with the channel estimator's alignment, in floating point.

    Stored values keep the timing and common phase labels of the symbol that
    wrote them. Each data symbol predicts its phase and slope from second-order
    trackers and the window move, rotates the stored values to it, measures
    the phase and slope errors on its pilots and updates the trackers.

    A preamble seeds both rates from the last tracking-only symbol under the
    record rules of the estimator (distance 1, 2 or 4, every sequence number
    in turn up to the target, the same N, L and D, no abort), the
    plausibility bound of one sample per symbol and the common-phase limit
    x_max. It does not apply the estimator's S/N gate. The gate is a
    calibrated decision that drops seeds it predicts to be worse than none,
    and this chain shows what the seed itself delivers, so a useful seed
    dropped by the unit shows up as a loss against it. Sequence numbers are
    checked only when the caller gives them.

    With start_rates given (timing slope and common phase per symbol,
    radians), a restart takes them in place of zero and of any seed. At a
    change of N or L without a restart both rates are scaled to the new
    symbol length. weights, when set, are the maximum-ratio weights of the
    antennas in the sums over antennas that steer all of them.
    gates, when given, maps the seq of a seeding preamble to the estimator's
    own decisions (slope seed taken, common-phase seed taken), and a seed
    is then taken only where the estimator took it.
    """

    KP = 2.0 ** -2
    KI = 2.0 ** -4

    def __init__(self, time_shift=0, start_rates=None, gates=None):
        self.time_shift = time_shift
        self.start_rates = None if start_rates is None else tuple(start_rates)
        self.gates = gates
        self.cfg = None
        self.grid = None
        self.rate_r = self.rate_p = 0.0
        self.record = None
        self.moves = 0.0
        self.seed_r = self.seed_p = None
        self.last_seq = None
        self.broken = True
        self.l_code = None
        self.weights = None

    def sequence(self, seq, lock_first=False):
        """Sequence check of every symbol before it is processed.

        A number other than the last plus one, or the lock flag, restarts the
        rates at the next preamble. A number other than the expected one voids
        the seed record.
        """
        if seq is None:
            return
        seq &= SEQ_MASK
        if (self.last_seq is None or seq != (self.last_seq + 1) & SEQ_MASK or lock_first):
            self.broken = True
        self.last_seq = seq
        if self.record is not None and self.record["expect"] is not None:
            if seq != self.record["expect"]:
                self.record = None
            else:
                self.record["expect"] = (seq + 1) & SEQ_MASK

    def train(self, cfg, symbol, spectra, distance, abort, move, seq=None, l_code=None):
        """Tracking-only symbol: records its pilots for the seed at the next preamble."""
        if abort:
            self.moves += 2 * np.pi * move / cfg.n
            return
        mask = pilot_mask(cfg, symbol)
        ls = spectra[:, mask] / reference_values(cfg.n)[mask]
        self.record = None
        if distance in (1, 2, 4):
            self.record = dict(n=cfg.n, d=cfg.d, l=l_code, k=subcarriers(cfg.n)[mask], ls=ls,
                               distance=distance,
                               target=None if seq is None else (seq + distance) & SEQ_MASK,
                               expect=None if seq is None else (seq + 1) & SEQ_MASK)
        self.moves = 0.0

    def seed(self, cfg, spectra, move):
        """Slope and common-phase change per symbol from the recorded pilots to this preamble.

        The slope change is removed from the common phase to first order.
        Returns both rates and the slope change over the whole distance.
        """
        record = self.record
        n, d, k, stored, distance = (record["n"], record["d"], record["k"], record["ls"],
                                     record["distance"])
        turn = self.moves + 2 * np.pi * move / n
        at = np.searchsorted(subcarriers(n), k)
        ls = spectra[:, at] / reference_values(n)[at]
        z = np.sum(weigh(ls * np.conj(stored * np.exp(1j * turn * k)[None, :]), self.weights),
                   axis=0)
        lag = d << max(0, int(np.log2(n)) - int(np.log2(d // 3)) - 5)
        index = {int(v): m for m, v in enumerate(k)}
        pairs = [(m, index[int(v) - lag]) for m, v in enumerate(k) if int(v) - lag in index]
        error_r = (np.angle(sum(z[m] * np.conj(z[prev]) for m, prev in pairs)) / lag
                   if pairs else 0.0)
        error_p = np.angle(np.sum(z * (1 - 1j * error_r * k)))
        return error_r / distance, error_p / distance, error_r

    def record_holds(self, cfg, seq, l_code):
        record = self.record
        if record is None or record["n"] != cfg.n or record["d"] != cfg.d:
            return False
        if l_code is not None and record["l"] is not None and l_code != record["l"]:
            return False
        # the expected number has already been checked and advanced
        return seq is None or record["target"] is None or (seq & SEQ_MASK) == record["target"]

    def preamble(self, cfg, spectra, move=0, abort=False, seq=None, l_code=None):
        restart = self.cfg is None or self.broken
        if abort:
            # the unit keeps no estimate after an aborted preamble
            self.broken = True
        else:
            self.broken = False
            given = restart and self.start_rates is not None
            if restart:
                self.rate_r, self.rate_p = self.start_rates if given else (0.0, 0.0)
            elif (l_code is not None and self.l_code is not None
                  and (cfg.n != self.cfg.n or l_code != self.l_code)):
                old = self.cfg.n + 8 * self.l_code
                new = cfg.n + 8 * l_code
                self.rate_r *= (new / cfg.n) / (old / self.cfg.n)
                self.rate_p *= new / old
            if self.record_holds(cfg, seq, l_code):
                self.seed_r, self.seed_p, change = self.seed(cfg, spectra, move)
                slope_ok, phase_ok = True, True
                if self.gates is not None:
                    key = None if seq is None else seq & SEQ_MASK
                    slope_ok, phase_ok = self.gates.get(key, (False, False))
                # one sample per symbol from N 1,024 on, 2^22 of 2^32 below
                bound = 2 * np.pi * 2.0 ** min(-10, -int(np.log2(cfg.n)))
                if not given and abs(self.seed_r) < bound:
                    if slope_ok:
                        self.rate_r = self.seed_r
                    if abs(change) * (13 * cfg.n // 32) <= X_MAX and phase_ok:
                        self.rate_p = self.seed_p
        self.record = None

        self.cfg = cfg
        self.l_code = l_code
        mask = preamble_mask(cfg.n)
        ls = spectra[:, mask] / reference_values(cfg.n)[mask]
        k = subcarriers(cfg.n)[mask]
        keep = k % (cfg.d // 3) == 0
        self.grid_k = k[keep]
        self.grid = ls[:, keep]
        self.phase = np.mod(self.grid_k // (cfg.d // 3), 3)
        # the timing phase starts from the preamble's own slope
        slope = preamble_slope(k, ls, self.weights)
        self.label_r = np.full(3, slope)
        self.label_p = np.zeros(3)
        self.post_r = slope
        self.post_p = 0.0

    def symbol(self, symbol, spectra, move):
        cfg = self.cfg
        n = cfg.n
        spacing = cfg.d // 3
        self.moves += 2 * np.pi * move / n
        pred_r = self.post_r + self.rate_r + 2 * np.pi * move / n
        pred_p = self.post_p + self.rate_p
        theta = ((pred_p - self.label_p[self.phase])
                 + self.grid_k * (pred_r - self.label_r[self.phase]))
        aligned = self.grid * np.exp(1j * theta)[None, :]

        stagger = (symbol - 1) % 3
        mask = pilot_mask(cfg, symbol)
        k = subcarriers(n)[mask]
        ls = spectra[:, mask] / reference_values(n)[mask]
        pos = np.searchsorted(self.grid_k, k)
        z = np.sum(weigh(ls * np.conj(aligned[:, pos]), self.weights), axis=0)
        lag = cfg.d << max(0, int(np.log2(n)) - int(np.log2(spacing)) - 5)
        index = {int(v): m for m, v in enumerate(k)}
        pairs = [(m, index[int(v) - lag]) for m, v in enumerate(k) if int(v) - lag in index]
        error_p = np.angle(np.sum(z))
        error_r = (np.angle(sum(z[m] * np.conj(z[prev]) for m, prev in pairs)) / lag
                   if pairs else 0.0)
        self.post_r = pred_r + self.KP * error_r
        self.post_p = pred_p + self.KP * error_p
        self.rate_r += self.KI * error_r
        self.rate_p += self.KI * error_p

        weight = 2.0 ** -self.time_shift
        updated = aligned.copy()
        updated[:, pos] = aligned[:, pos] + weight * (ls - aligned[:, pos])
        self.grid[:, pos] = updated[:, pos]
        self.label_r[stagger] = self.post_r
        self.label_p[stagger] = self.post_p
        # the stored values of the other phases keep their own labels
        return interpolate_grid(subcarriers(n), self.grid_k, updated, pred_r)


class WindowReceiver:
    """Float chain on FFT input windows (descriptor dict, samples[ant, N]).

    The descriptor supplies the symbol index, the window move and the N, D
    and modulation codes. Antennas outside ant_en are left out of the
    combining. With track set, stored estimates are aligned as the channel
    estimator aligns them; otherwise they are used as stored. start_rates
    and gates go to the trackers.
    """

    def __init__(self, ant_en=0xF, time_shift=1, track=True, start_rates=None, gates=None):
        self.ant_en = ant_en
        self.track = track
        self.grid = (TrackingGrid(time_shift, start_rates=start_rates, gates=gates) if track
                     else EstimateGrid(time_shift))

    def run(self, windows, weights=None):
        """Combined values y/g of every data window, keyed by seq.

        weights maps a seq to the per-antenna combining weights 1/sigma^2 of
        that symbol (every antenna of the window); equal weights otherwise.
        """
        from .tx import Config
        out = {}
        steer = None
        for desc, samples in windows:
            cfg = Config.from_codes(desc["n_code"], 1, 0, desc["d_code"], desc["m_code"], 1)
            rows = np.asarray(samples, dtype=complex)
            keep = [a for a in range(rows.shape[0]) if (self.ant_en >> a) & 1]
            # Preambles carry no combining weights, so the trackers keep those
            # of the last data symbol.
            if weights is not None and weights.get(desc["seq"]) is not None:
                given = np.asarray(weights[desc["seq"]], dtype=float)[keep]
                if given.size and given.max() > 0:
                    steer = given / given.max()
            if self.track:
                self.grid.weights = steer
            spectra = np.fft.fftshift(np.fft.fft(rows[keep], axis=1), axes=1)
            flags = desc.get("flags", 0)
            abort = bool((flags >> FLAG_ABORT) & 1)
            if self.track:
                self.grid.sequence(desc.get("seq"), bool((flags >> FLAG_LOCK_FIRST) & 1))
            if desc["sym"] == 0:
                if self.track:
                    self.grid.preamble(cfg, spectra, desc.get("move", 0), abort,
                                       desc.get("seq"), desc.get("l_code"))
                else:
                    self.grid.preamble(cfg, spectra)
                continue
            # a tracking-only window only seeds the trackers at the next preamble
            if (desc.get("flags", 0) >> FLAG_TRAIN) & 1:
                if self.track:
                    self.grid.train(cfg, desc["sym"], spectra,
                                    (desc.get("k", 0) + 1 - desc["sym"]) & 0xFF, abort,
                                    desc.get("move", 0), desc.get("seq"), desc.get("l_code"))
                continue
            if self.grid.grid is None or self.grid.cfg.n != cfg.n or self.grid.cfg.d != cfg.d:
                continue
            if self.track:
                estimate = self.grid.symbol(desc["sym"], spectra, desc.get("move", 0))
            else:
                self.grid.update(desc["sym"], spectra)
                estimate = self.grid.interpolate()
            mask = data_mask(cfg, desc["sym"])
            h = estimate[:, mask]
            r = spectra[:, mask]
            w = np.ones(len(keep))
            if weights is not None and desc["seq"] in weights:
                w = np.asarray(weights[desc["seq"]], dtype=float)[keep]
            y = np.sum(w[:, None] * np.conj(h) * r, axis=0)
            g = np.sum(w[:, None] * np.abs(h) ** 2, axis=0)
            out[desc["seq"]] = y / g
        return out
