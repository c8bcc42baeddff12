# =============================================================================
# demap.py : bit-exact model of the soft-bit demapper
# =============================================================================

import numpy as np

LLR_W = 6
LLR_MAX = 31
LLR_SLOTS = 10
STEP_FRAC = 16
STEP = {1: 46341, 2: 20724, 3: 10112, 4: 5026, 5: 2510}
UNIT_SHIFT = 12
GAIN_SHIFT = 6
PROD_SHIFT = 16
Y_W = 18
G_W = 18
YI_LSB, YQ_LSB, G_LSB, GEXP_LSB, MODE_BIT = 0, 18, 36, 54, 63

# combined-gain exponent g: 6-bit field, clamped to the combiner's range
GEXP_W = 6
GEXP_MIN = -24
GEXP_MAX = 24

# CSI code: eighths of an octave of G 2^-g, code 64 at 0 dB
CSI_MAX = 255
CSI_FRAC = 3
CSI_OFFSET = 65


def axis_bits(mcode):
    """Bits per axis for a modulation code (codes above 4 demap as 1024-QAM)."""
    mcode = int(mcode)
    return 5 if mcode & 4 else (mcode & 3) + 1


def step_of(mcode):
    """PAM step c = sqrt(3 / (2 (M^2 - 1))) in units of 2^-16."""
    return STEP[axis_bits(mcode)]


def gexp_signed(field):
    """Signed g of the 6-bit descriptor field."""
    field = int(field) & ((1 << GEXP_W) - 1)
    return field - (1 << GEXP_W) if field >> (GEXP_W - 1) else field


def gexp_clamp(gexp):
    return min(max(int(gexp), GEXP_MIN), GEXP_MAX)


def csi(g, gexp=0):
    """CSI code of the combined gain G with exponent g."""
    e = gexp_clamp(gexp)
    out = []
    for value in np.atleast_1d(np.asarray(g, dtype=np.int64)):
        value = int(value)
        if value <= 0:
            out.append(0)
            continue
        lead = value.bit_length() - 1
        frac = ((value << CSI_FRAC) >> lead) & ((1 << CSI_FRAC) - 1)
        code = ((lead - e) << CSI_FRAC) + frac + CSI_OFFSET
        out.append(min(max(code, 0), CSI_MAX))
    return np.array(out, dtype=np.int64)


def _axis(y, unit, gain, nb, shift):
    """Signed LLRs (count, nb) of one axis, most significant bit first."""
    y16 = y * 16
    res = y16.copy()
    level = np.zeros_like(y)
    for k in range(nb - 1, -1, -1):
        bit = (res >= 0).astype(np.int64)
        level |= bit << k
        res = np.where(bit == 1, res - (unit << k), res + (unit << k))
    out = np.zeros((y.size, nb), dtype=np.int64)
    top = (1 << nb) - 1
    for p in range(nb):
        jb = (level >> p) & 1
        high = level & ~((1 << (p + 1)) - 1)
        opposite = high | ((1 - jb) << p) | (jb * ((1 << p) - 1))
        dist = opposite - level
        mid = opposite + level - top
        gray = jb ^ ((level >> (p + 1)) & 1)
        err = unit * mid - y16
        diff = np.maximum(err * dist, 0)
        prod = diff * gain
        if shift >= 1:
            half = (prod >> (shift - 1)) & 1
            mag = np.minimum((prod >> shift) + half, LLR_MAX)
        else:
            mag = np.minimum(prod << -shift, LLR_MAX)
        out[:, nb - 1 - p] = np.where(gray == 1, -mag, mag)
    return out


def llr(y_i, y_q, g, mcode, scale, gexp=0):
    """Signed LLRs (count, 2*bits) in bit order b0 .. b(m-1)."""
    y_i = np.atleast_1d(np.asarray(y_i, dtype=np.int64))
    y_q = np.atleast_1d(np.asarray(y_q, dtype=np.int64))
    g = np.atleast_1d(np.asarray(g, dtype=np.int64))
    nb = axis_bits(mcode)
    step = STEP[nb]
    unit = (g * step) >> UNIT_SHIFT
    gain = (step * int(scale)) >> GAIN_SHIFT
    shift = PROD_SHIFT + gexp_clamp(gexp)
    return np.concatenate([_axis(y_i, unit, gain, nb, shift),
                           _axis(y_q, unit, gain, nb, shift)], axis=1)


def pack_llr(values):
    """TDATA words from signed LLR rows."""
    words = []
    for row in np.asarray(values, dtype=np.int64):
        word = 0
        for i, value in enumerate(row):
            word |= (int(value) & ((1 << LLR_W) - 1)) << (LLR_W * i)
        words.append(word)
    return words


def pack_symbol(y_i, y_q, g, gexp=0):
    mask = (1 << Y_W) - 1
    field = (int(gexp) & ((1 << GEXP_W) - 1)) << GEXP_LSB
    return [(int(a) & mask) << YI_LSB | (int(b) & mask) << YQ_LSB
            | (int(c) & ((1 << G_W) - 1)) << G_LSB | field | 1 << MODE_BIT
            for a, b, c in zip(np.atleast_1d(y_i), np.atleast_1d(y_q), np.atleast_1d(g))]


def demap(y_i, y_q, g, mcode, scale, mode=0, gexp=0):
    """TDATA words and CSI of a run of subcarriers of one symbol.

    gexp is the combiner's exponent g as a signed integer; a field outside
    -32 to 31 is taken modulo 64, as the 6-bit descriptor field holds it.
    """
    gexp = gexp_signed(gexp)
    if mode:
        data = pack_symbol(y_i, y_q, g, gexp)
    else:
        data = pack_llr(llr(y_i, y_q, g, mcode, scale, gexp))
    return data, [int(c) for c in csi(g, gexp)]


def unpack_llr(word, count):
    """Signed LLRs of one TDATA word."""
    out = []
    for i in range(count):
        value = (int(word) >> (LLR_W * i)) & ((1 << LLR_W) - 1)
        out.append(value - (1 << LLR_W) if value >= 1 << (LLR_W - 1) else value)
    return out


def unpack_gexp(word):
    """Signed g of a symbol-mode TDATA word."""
    return gexp_signed(int(word) >> GEXP_LSB)
