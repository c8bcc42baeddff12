# =============================================================================
# chest_stim.py : frequency-domain stimulus for estimator and combiner tests
# =============================================================================

import numpy as np

from vzmodel import layout, tx

D_CODES = {6: 0, 12: 1, 24: 2}


def multipath(rng, num_ant, taps=6, spread=24):
    """Per-antenna impulse responses with an exponential profile, unit power."""
    delays = np.sort(rng.choice(spread, size=taps, replace=False))
    power = np.exp(-delays / (spread / 3.0))
    power /= power.sum()
    gains = (rng.standard_normal((num_ant, taps))
             + 1j * rng.standard_normal((num_ant, taps))) * np.sqrt(power / 2)
    return delays, gains


def response(delays, gains, n):
    k = np.arange(-n // 2, n // 2)
    ramp = np.exp(-2j * np.pi * np.outer(delays, k) / n)
    return gains @ ramp


class Stream:
    """A sequence of FD symbols with descriptors and transmitted points."""

    def __init__(self, num_ant=4, n=1024, d=12, bits=4, k=9, snr_db=30.0,
                 seed=1, taps=6, spread=24, level=2.0 ** 12, ant_en=None,
                 backoff=0, ici=False):
        self.rng = np.random.default_rng(seed)
        self.backoff = backoff
        self.ici = ici
        self.num_ant = num_ant
        self.cfg = tx.Config(n=n, l=max(8, n // 4), b=8, d=d, bits=bits, k=k)
        self.snr_db = snr_db
        self.level = level
        self.delays, self.gains = multipath(self.rng, num_ant, taps, spread)
        self.ant_en = (1 << num_ant) - 1 if ant_en is None else ant_en
        self.seq = 0
        self.frame = 0
        self.tau = 0.0
        self.phase = 0.0
        self.symbols = []

    def frame_symbols(self, count=None, drift=0.0, cpe=0.0, moves=None,
                      bexp_bump=None, abort=None, noise_db=None, first=0, train=False,
                      drift_preamble=False, preamble_move=0):
        """Append one frame: preamble then `count` data symbols.

        `first` drops the symbols before it (the part of a lock frame that has
        passed), `train` marks the kept ones tracking-only, and
        `drift_preamble` lets the drift and the common phase advance at the
        preamble too, as they do on air. `preamble_move` moves the preamble's
        window.
        """
        cfg = self.cfg
        count = cfg.k if count is None else count
        n = cfg.n
        kk = tx.subcarriers(n)
        used = tx.used_mask(n)
        ref = tx.reference_values(n)
        h_base = response(self.delays, self.gains, n)
        # a window placed `backoff` samples before the prefix end delays the channel
        if self.backoff:
            h_base = h_base * np.exp(-2j * np.pi * kk * self.backoff / n)[None, :]
        snr = self.snr_db if noise_db is None else noise_db
        sigma = self.level * 10 ** (-snr / 20.0)
        for j in range(count + 1):
            move = 0
            if j < first:
                self.tau += drift if (j > 0 or drift_preamble) else 0.0
                self.phase += cpe if (j > 0 or drift_preamble) else 0.0
                continue
            if j == 0 and drift_preamble:
                self.tau += drift
                self.phase += cpe
            if j == 0:
                move = preamble_move
                self.tau += move
            if j > 0:
                self.tau += drift
                self.phase += cpe
                if moves is not None and j in moves:
                    move = moves[j]
                elif self.tau > 0.5:
                    move = -1
                elif self.tau < -0.5:
                    move = 1
                self.tau += move
            dat = np.zeros(n, dtype=bool)
            if j == 0:
                x = np.where(tx.preamble_mask(n), ref, 0).astype(complex)
            else:
                pil = tx.pilot_mask(cfg, j)
                dat = tx.data_mask(cfg, j)
                bits = self.rng.integers(0, 2, size=int(dat.sum()) * cfg.bits)
                x = np.zeros(n, dtype=complex)
                x[pil] = ref[pil]
                x[dat] = tx.qam_map(bits, cfg.bits)
            rot = np.exp(1j * (2 * np.pi * kk * self.tau / n + self.phase))
            y = h_base * x[None, :] * rot[None, :] * self.level
            noise = (self.rng.standard_normal(y.shape)
                     + 1j * self.rng.standard_normal(y.shape)) * sigma / np.sqrt(2)
            y = y + noise
            if self.ici and drift:
                y = y + self.interference(h_base * rot[None, :], x, used, drift / (n + cfg.l),
                                          j == 0)
            for a in range(self.num_ant):
                if not (self.ant_en >> a) & 1:
                    y[a] = 0
            peak = max(np.abs(y.real).max(), np.abs(y.imag).max())
            bexp = max(0, int(np.ceil(np.log2(peak / 32000.0))) + 8)
            if bexp_bump is not None and j in bexp_bump:
                bexp += bexp_bump[j]
            scale = 2.0 ** (8 - bexp)
            mi = np.clip(np.round(y.real * scale), -32768, 32767).astype(np.int64)
            mq = np.clip(np.round(y.imag * scale), -32768, 32767).astype(np.int64)
            r = np.stack([mi.T, mq.T], axis=2)
            flags = 0
            if abort is not None and j in abort:
                flags |= 1 << 2
            if train:
                flags |= 1 << 6
            desc = dict(seq=self.seq & 0xFFFF, frame=self.frame, sym=j, tag=0,
                        n_code=cfg.n_code, l_code=cfg.l_code, b_code=cfg.b_code,
                        d_code=cfg.d_code, m_code=cfg.m_code, k=cfg.k,
                        move=move, bexp=bexp - BEXP_FIELD_OFFSET, flags=flags)
            self.symbols.append(dict(desc=desc, r=r, x=x, used=used, data_mask=dat,
                                     h_true=h_base * rot[None, :] * self.level
                                     * 2.0 ** (8 - bexp),
                                     sigma=sigma * 2.0 ** (8 - bexp), kk=kk))
            self.seq += 1
        self.frame += 1
        return self.symbols

    def interference(self, h, x, used, eps, preamble):
        """Interference of the drift within a symbol, as noise of its power.

        Subcarrier k turns by up to pi k eps on either side. A data symbol
        receives (pi k eps)^2/3 of its own power. The odd subcarriers of a
        preamble carry no signal and receive (pi k eps)^2/4 of the power of
        their neighbours, the even ones (pi k eps)^2/12 of their own.
        """
        kk = tx.subcarriers(h.shape[1])
        turn = (np.pi * kk * eps) ** 2
        power = np.abs(h * self.level) ** 2
        if preamble:
            share = np.where(x != 0, turn / 12, np.where(used, turn / 4, 0.0))
        else:
            share = turn / 3 * np.abs(x) ** 2
        sigma = np.sqrt(share * power / 2)
        return sigma * (self.rng.standard_normal(h.shape) + 1j * self.rng.standard_normal(h.shape))


# The unit uses only exponent differences, so the descriptor field is offset to
# span negative and positive values as the FFT's signed exponent does
BEXP_FIELD_OFFSET = 10


def pack_desc(desc, fields):
    """Descriptor word from field values and an LSB layout dict."""
    word = 0
    for name, (lsb, width) in fields.items():
        value = desc.get(name, 0) & ((1 << width) - 1)
        word |= value << lsb
    return word


DESC_LAYOUT = layout.DESC_FIELDS
