# =============================================================================
# mrc.py : bit-exact combiner model
# =============================================================================

import numpy as np

KIND_DATA = 1
U_SHIFT = 14
Y_W = 18
G_W = 18


def _round_shift(value, shift):
    """Round half up by 2^shift (shift may be negative: left shift)."""
    if shift > 0:
        return (value + (1 << (shift - 1))) >> shift
    return value << (-shift)


def combine(kind, h, r, w_man, w_exp, ant_en):
    """Combine one symbol.

    kind: (N,) item kinds; h, r: (N, num_ant, 2) integer arrays;
    w_man, w_exp: per-antenna weight mantissa and exponent;
    returns (index, y_i, y_q, g) of the data subcarriers in order.
    """
    num_ant = h.shape[1]
    man = [w_man[a] if (ant_en >> a) & 1 else 0 for a in range(num_ant)]
    live = [w_exp[a] for a in range(num_ant) if man[a]]
    e_min = min(live) if live else 63
    idx = np.nonzero(np.asarray(kind) == KIND_DATA)[0]
    yi = np.zeros(len(idx), dtype=np.int64)
    yq = np.zeros(len(idx), dtype=np.int64)
    g = np.zeros(len(idx), dtype=np.int64)
    hi_all = h[idx, :, 0].astype(np.int64)
    hq_all = h[idx, :, 1].astype(np.int64)
    ri_all = r[idx, :, 0].astype(np.int64)
    rq_all = r[idx, :, 1].astype(np.int64)
    for a in range(num_ant):
        sh = U_SHIFT + min(w_exp[a] - e_min, 31) if man[a] else U_SHIFT
        ui = np.clip((hi_all[:, a] * man[a] + (1 << (sh - 1))) >> sh,
                     -(1 << 17), (1 << 17) - 1)
        uq = np.clip((hq_all[:, a] * man[a] + (1 << (sh - 1))) >> sh,
                     -(1 << 17), (1 << 17) - 1)
        yi += ui * ri_all[:, a] + uq * rq_all[:, a]
        yq += ui * rq_all[:, a] - uq * ri_all[:, a]
        g += ui * hi_all[:, a] + uq * hq_all[:, a]
    shift = e_min - U_SHIFT
    lim = (1 << (Y_W - 1)) - 1
    yi = np.clip(np.array([_round_shift(int(v), shift) for v in yi]), -lim - 1, lim)
    yq = np.clip(np.array([_round_shift(int(v), shift) for v in yq]), -lim - 1, lim)
    g = np.clip(np.array([_round_shift(int(v), shift) for v in g]), 0, (1 << G_W) - 1)
    return idx, yi, yq, g
