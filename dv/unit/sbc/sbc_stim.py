# =============================================================================
# sbc_stim.py : stream, channel and region generation for the correlator
# =============================================================================

import pathlib
import sys
from dataclasses import dataclass, field

import numpy as np

from vzmodel import sbc as model
from vzmodel.layout import read_includes

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "acq"))
import acq_model  # noqa: E402

SAMPLE_MAX = 2 ** 15 - 1
RMS = 2.0 ** 11
TIME_MOD = 1 << 32
SLOTS = 4
TAP_DELAY = 8

# -----------------------------------------------------------------------------
# Reset values of the correlator registers
# -----------------------------------------------------------------------------
REGISTER_MAP = read_includes(("vz_regmap.vh",))


def default_programming():
    """SBC_MODE and SBC_THRESH after reset, from the register map."""
    return REGISTER_MAP["RV_SBC_MODE"], REGISTER_MAP["RV_SBC_THRESH"]

# -----------------------------------------------------------------------------
# Channels
# -----------------------------------------------------------------------------


@dataclass
class Channel:
    delays: np.ndarray
    taps: np.ndarray

    def residual_delay(self, level_db):
        """Smallest d with the power at delays >= d below level_db of the total."""
        power = np.abs(self.taps) ** 2
        total = power.sum()
        limit = total * 10 ** (level_db / 10)
        for d in range(int(self.delays.max()) + 2):
            if power[self.delays >= d].sum() < limit:
                return d
        return int(self.delays.max()) + 1

    @property
    def max_delay(self):
        return int(self.delays[np.abs(self.taps) > 0].max())


def exponential(rng, paths=15, max_delay=127, trms=12.0):
    """The reference paper's exponential profile, section II, one realization."""
    delays = np.rint(np.linspace(0, max_delay, paths)).astype(np.int64)
    var = np.exp(-delays / trms)
    taps = (rng.normal(size=paths) + 1j * rng.normal(size=paths)) * np.sqrt(var / 2)
    taps /= np.sqrt(np.sum(np.abs(taps) ** 2))
    return Channel(delays, taps)


def paths(delays, gains_db):
    g = 10 ** (np.asarray(gains_db, dtype=float) / 20)
    taps = g * np.exp(1j * np.linspace(0.3, 2.1, len(g)))
    taps /= np.sqrt(np.sum(np.abs(taps) ** 2))
    return Channel(np.asarray(delays, dtype=np.int64), taps)


# -----------------------------------------------------------------------------
# Transmitted symbols
# -----------------------------------------------------------------------------
def preamble_references(rng, channel, snr_db, n, l, count, num_ant=1, rms=RMS):
    """Plateau references that acquisition measures on count preambles sent
    through the channel at snr_db, each with its own noise."""
    body = acq_model.preamble_body(n)
    body = body / np.sqrt(np.mean(np.abs(body) ** 2))
    tx = np.concatenate([np.zeros(n), body[-l:], body, np.zeros(n)])
    h = np.zeros(int(channel.delays.max()) + 1, dtype=complex)
    np.add.at(h, channel.delays, channel.taps)
    clean = np.convolve(tx, h)[:tx.size]
    sigma = np.sqrt(10 ** (-snr_db / 10) / 2)
    thresh = REGISTER_MAP["RV_ACQ_THRESH"]
    refs = []
    for _ in range(count):
        i = np.zeros((tx.size, num_ant), dtype=np.int64)
        q = np.zeros((tx.size, num_ant), dtype=np.int64)
        for a in range(num_ant):
            rx = (clean * np.exp(1j * 0.7 * a) + sigma * (rng.normal(size=tx.size)
                                                         + 1j * rng.normal(size=tx.size))) * rms
            i[:, a] = np.clip(np.rint(rx.real), -SAMPLE_MAX - 1, SAMPLE_MAX)
            q[:, a] = np.clip(np.rint(rx.imag), -SAMPLE_MAX - 1, SAMPLE_MAX)
        refs.append(acq_model.search_reference(i, q, n, thresh))
    return refs




def ofdm_symbol(rng, n, l):
    """One OFDM symbol with QPSK on the used band, prefix included."""
    ku = 13 * n // 32
    spec = np.zeros(n, dtype=complex)
    k = np.arange(-ku, ku + 1)
    k = k[k != 0]
    spec[k % n] = (rng.choice([-1, 1], k.size) + 1j * rng.choice([-1, 1], k.size))
    body = np.fft.ifft(spec)
    body *= 1.0 / np.sqrt(np.mean(np.abs(body) ** 2))
    return np.concatenate([body[-l:], body])


@dataclass
class Stream:
    """Received groups with their symbol layout."""
    i: np.ndarray
    q: np.ndarray
    prefix: list = field(default_factory=list)
    cfg: list = field(default_factory=list)


def build_stream(rng, symbols, num_ant, channel=None, snr_db=None, lead=256,
                 tail=None, cfo=0.0, rms=RMS, silent_from=None, silent_to=None):
    """symbols: list of (n, l). Returns the quantized stream and prefix starts.
    With silent_from the transmitter stops at that sample, up to silent_to if
    given, and noise goes on."""
    parts = []
    prefix = []
    pos = lead
    for n, l in symbols:
        parts.append(ofdm_symbol(rng, n, l))
        prefix.append(pos)
        pos += n + l
    tail = tail if tail is not None else symbols[-1][0] + 64
    tx = np.concatenate([np.zeros(lead)] + parts + [np.zeros(tail)])
    if silent_from is not None:
        tx[silent_from:silent_to] = 0
    # lead and tail carry noise only
    total = tx.size
    out_i = np.zeros((total, 4), dtype=np.int64)
    out_q = np.zeros((total, 4), dtype=np.int64)
    for a in range(num_ant):
        if channel is None:
            rx = tx.copy()
        else:
            h = np.zeros(int(channel.delays.max()) + 1, dtype=complex)
            np.add.at(h, channel.delays, channel.taps)
            if a:
                h = h * np.exp(1j * 0.7 * a)
            rx = np.convolve(tx, h)[:total]
        if cfo:
            rx = rx * np.exp(2j * np.pi * cfo * np.arange(total) / symbols[0][0])
        if snr_db is not None:
            sigma = np.sqrt(10 ** (-snr_db / 10) / 2)
            rx = rx + sigma * (rng.normal(size=total) + 1j * rng.normal(size=total))
        rx = rx * rms
        out_i[:, a] = np.clip(np.rint(rx.real), -SAMPLE_MAX - 1, SAMPLE_MAX)
        out_q[:, a] = np.clip(np.rint(rx.imag), -SAMPLE_MAX - 1, SAMPLE_MAX)
    return Stream(out_i, out_q, prefix, list(symbols))


# -----------------------------------------------------------------------------
# Regions and frames
# -----------------------------------------------------------------------------

NCODE = {256: 0, 512: 1, 1024: 2, 2048: 3, 4096: 4}
BCODE = {8: 0, 16: 1, 32: 2}


def desc_word(seq, tag, ncode, lcode, bcode):
    # field positions of the shared descriptor layout
    seq_lsb, frame_lsb, sym_lsb, tag_lsb = 0, 16, 32, 40
    n_lsb = tag_lsb + 4
    l_lsb = n_lsb + 3
    b_lsb = l_lsb + 8
    return ((seq << seq_lsb) | (tag << tag_lsb) | (ncode << n_lsb) |
            (lcode << l_lsb) | (bcode << b_lsb))


@dataclass
class Plan:
    """Frame-by-frame stimulus of the player."""
    stream: Stream
    t0: int
    num_ant: int
    log2_nmax: int = 11
    valid: np.ndarray = None
    rst_n: np.ndarray = None
    lock: np.ndarray = None
    thresh: np.ndarray = None
    mode: np.ndarray = None
    avg: np.ndarray = None
    act_n: np.ndarray = None
    ant_en: np.ndarray = None
    issue: np.ndarray = None
    regions: list = field(default_factory=list)
    issue_frames: list = field(default_factory=list)
    references: list = field(default_factory=list)
    reference_slots: dict = field(default_factory=dict)
    reference_shifts: dict = field(default_factory=dict)

    def __post_init__(self):
        frames = self.stream.i.shape[0]
        self.valid = np.ones(frames, dtype=np.int64)
        self.rst_n = np.ones(frames, dtype=np.int64)
        self.rst_n[:4] = 0
        self.lock = np.zeros(frames, dtype=np.int64)
        self.thresh = np.full(frames, 58982, dtype=np.int64)
        self.mode = np.zeros(frames, dtype=np.int64)
        self.avg = np.full(frames, 1, dtype=np.int64)
        self.act_n = np.full(frames, 2, dtype=np.int64)
        self.ant_en = np.full(frames, (1 << self.num_ant) - 1, dtype=np.int64)
        self.issue = np.zeros(frames, dtype=np.int64)

    def add_gaps(self, rng, prob):
        """Insert frames without a group; groups keep their time base."""
        frames = self.stream.i.shape[0]
        gaps = rng.random(frames) < prob
        gaps[:8] = False
        order = []
        for g in range(frames):
            if gaps[g]:
                order.append(-1)
            order.append(g)
        self.frame_group = np.array(order)

    def frame_of_group(self, g):
        fg = getattr(self, "frame_group", None)
        if fg is None:
            return g
        return int(np.nonzero(fg == g)[0][0])

    def time(self, g):
        return (self.t0 + g) % TIME_MOD

    def region(self, sym, b, seq, tag=1, first=False, widen=0, issue_lead=None):
        n, l = self.stream.cfg[sym]
        p = self.stream.prefix[sym]
        extra = widen if first else 0
        rgn = model.Region(start=self.time(p - 2 * b - extra),
                           end=self.time(p + l + 2 * b + extra),
                           sched=self.time(p), ncode=NCODE[n], lcode=l // 8,
                           bcode=BCODE[b], seq=seq, tag=tag, first=first)
        lead = issue_lead if issue_lead is not None else 2 * b + extra + 40
        assert p - lead >= 8, "region issued before the stream starts"
        self.regions.append(rgn)
        self.issue_frames.append(p - lead)
        return rgn

    def reference(self, group, ref, slot=0, shifts=None):
        """Plateau reference strobed in the frame of group, in the cycle of
        slot, with the antenna shift vector (zero when None); None strobes a
        zero pair."""
        assert 0 <= slot < SLOTS
        self.references.append((group, ref))
        self.reference_slots[group] = slot
        self.reference_shifts[group] = list(shifts) if shifts else [0] * self.num_ant

    def reference_cycle(self, group):
        """Player cycle of the reference strobe in the frame of group."""
        return SLOTS * self.frame_of_group(group) + self.reference_slots.get(group, 0)

    def start_cycle(self, rgn):
        """Player cycle in which the tap bus carries slot 0 of group s + N."""
        g = model.time_diff(rgn.start, self.t0) + rgn.n
        return SLOTS * self.frame_of_group(g) + TAP_DELAY

    def reference_at_start(self, rgn, ref, cycles):
        """Reference strobed cycles after the correlation start of rgn (negative
        for before it); returns the group of the strobe."""
        at = self.start_cycle(rgn) + cycles
        group = self.group_of_frame(at // SLOTS)
        self.reference(group, ref, at % SLOTS)
        return group

    def group_of_frame(self, f):
        fg = getattr(self, "frame_group", None)
        g = f if fg is None else int(fg[f])
        assert g >= 0, "reference strobe in a frame without a group"
        return g

    def reference_after(self, k, ref, after=100):
        """Reference strobed after groups past the correlation end of region k,
        well clear of the evaluation of region k and of the next region."""
        rgn = self.regions[k]
        group = model.time_diff(rgn.end, self.t0) + rgn.n + after
        self.reference(group, ref)
        return group

    def write(self, folder, cap_taps=False):
        fg = getattr(self, "frame_group", None)
        if fg is None:
            fg = np.arange(self.stream.i.shape[0])
        lines = []
        issue = set(self.issue_frames)
        strobes = {g for g, _ in self.references}
        assert len(strobes) == len(self.references), "two references in one group"
        for f, g in enumerate(fg):
            gg = g if g >= 0 else int(fg[f + 1])
            word = (int(g >= 0) | (int(self.rst_n[gg]) << 1) | (int(self.lock[gg]) << 2) |
                    (int(g >= 0 and g in issue) << 3) | (int(self.thresh[gg]) << 4) |
                    (int(self.avg[gg]) << 20) | (int(self.act_n[gg]) << 25) |
                    (int(self.ant_en[gg]) << 28) | (int(self.mode[gg]) << 32) |
                    (int(g >= 0 and g in strobes) << 33) |
                    (self.reference_slots.get(g, 0) << 34))
            if g >= 0:
                for a in range(4):
                    s = (int(self.stream.i[g, a]) & 0xFFFF) | ((int(self.stream.q[g, a]) & 0xFFFF) << 16)
                    word |= s << (64 + 32 * a)
            lines.append(f"{word:048x}")
        (folder / "sbc_stim.hex").write_text("\n".join(lines) + "\n")
        order = sorted(range(len(self.regions)), key=lambda k: self.issue_frames[k])
        rl = []
        for k in order:
            r = self.regions[k]
            word = (r.start | (r.end << 32) | (r.sched << 64) | (int(r.first) << 96) |
                    (desc_word(r.seq, r.tag, r.ncode, r.lcode, r.bcode) << 128))
            rl.append(f"{word:056x}")
        (folder / "sbc_rgn.hex").write_text("\n".join(rl or ["0"]) + "\n")
        refs = []
        for group, ref in sorted(self.references, key=lambda r: r[0]):
            (num, num_exp), (den, den_exp) = ref or ((0, 0), (0, 0))
            vec = sum(u << (4 * a) for a, u in enumerate(self.reference_shifts.get(group, [])))
            refs.append(f"{num | (num_exp & 0xFF) << 16 | den << 24 | (den_exp & 0xFF) << 40 | vec << 48:016x}")
        (folder / "sbc_ref.hex").write_text("\n".join(refs or ["0"]) + "\n")
        (folder / "sbc_cfg.hex").write_text(
            f"{len(fg):08x}\n{self.t0 % TIME_MOD:08x}\n{int(cap_taps):08x}\n0\n")
        return len(fg)

    def model_stream(self):
        # a group index g is at array row g, time base t0 + g
        return (self.stream.i[:, :self.num_ant], self.stream.q[:, :self.num_ant], self.t0)

    def reg_at_start(self, rgn, values):
        """Value of a per-group input at the correlation start of rgn."""
        g = model.time_diff(rgn.start, self.t0) + rgn.n
        return int(values[min(g + 2, len(values) - 1)])

    def reg_at_strobe(self, k, values):
        """Register value in the cycle of the strobe of region k."""
        return int(values[self.issue_frames[k]])
