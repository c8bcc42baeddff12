# =============================================================================
# rx.py : transaction-level receiver chain from windows to soft bits
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import chest, demap, fft, mrc


@dataclass
class Settings:
    """Register values that the chain from the FFT on depends on."""

    num_ant: int = 4
    log2_nmax: int = 12
    ant_en: int = 0xF
    tf_shift: int = 1
    noise_floor: int = 16
    llr_scale: int = 16
    symbol_mode: int = 0


@dataclass
class Beat:
    """One expected soft-bit beat."""

    subcarrier: int
    data: int
    csi: int


@dataclass
class Symbol:
    """Expected output of one windowed symbol."""

    desc: dict
    bexp: int
    sat: bool
    snr: int
    beats: list = field(default_factory=list)
    y: np.ndarray = None
    g: np.ndarray = None
    g_exp: int = 0
    weights: np.ndarray = None
    seeds: tuple = None

    @property
    def seq(self):
        return self.desc["seq"]

    @property
    def is_data(self):
        return self.desc["sym"] != 0 and not (self.desc["flags"] >> chest.FLAG_TRAIN) & 1


class Chain:
    """FFT, channel estimator, combiner and demapper models in sequence.

    A window is the descriptor (decoded into a dict with seq, frame, sym, tag,
    n_code, d_code, m_code, move and flags) and the N samples of every antenna
    as a complex integer array (antennas, N), the FFT input of one symbol.
    """

    def __init__(self, settings):
        self.settings = settings
        self.estimator = chest.Chest(settings.num_ant, settings.log2_nmax)

    def reset(self):
        self.estimator.reset()

    def window(self, desc, samples):
        s = self.settings
        n = 256 << desc["n_code"]
        samples = np.asarray(samples)
        if samples.shape != (s.num_ant, n):
            raise ValueError(f"window of seq {desc['seq']} holds {samples.shape} samples")
        spectrum = fft.fft_symbol(samples, 8 + desc["n_code"])
        mant = spectrum["mant"]
        received = np.stack([mant.real.T, mant.imag.T], axis=2).astype(np.int64)
        ce_desc = dict(desc, bexp=spectrum["bexp"])
        estimate = self.estimator.symbol(ce_desc, received, s.ant_en, s.tf_shift,
                                         s.noise_floor)
        out = Symbol(ce_desc, spectrum["bexp"], spectrum["sat"], estimate["snr"])
        if "seed_kept" in estimate:
            out.seeds = (estimate["seed_kept"], estimate["seed_phase_kept"])
        if estimate.get("train"):
            return out
        out.weights = np.array([m * 2.0 ** -e for m, e in
                                zip(estimate["w_man"], estimate["w_exp"])])
        if desc["sym"] == 0:
            return out
        index, y_i, y_q, g = mrc.combine(estimate["kind"], estimate["h"], received,
                                         estimate["w_man"], estimate["w_exp"], s.ant_en)
        data, csi = demap.demap(y_i, y_q, g, desc["m_code"], s.llr_scale, s.symbol_mode,
                                gexp=estimate["g_exp"])
        out.y = y_i + 1j * y_q
        out.g = g
        out.g_exp = estimate["g_exp"]
        out.beats = [Beat(int(i) - n // 2, d, c) for i, d, c in zip(index, data, csi)]
        return out

    def run(self, windows):
        return [self.window(desc, samples) for desc, samples in windows]
