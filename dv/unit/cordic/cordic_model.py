# =============================================================================
# cordic_model.py : bit-exact model of the pipelined CORDIC
# =============================================================================

import math

import numpy as np

X_GUARD = 3
Z_GUARD = 3


def atan_table(angle_w, stages):
    zw = angle_w + Z_GUARD
    table = []
    for i in range(stages):
        q31 = int(round(math.atan(2.0 ** -i) / math.pi * 2 ** 31))
        table.append((q31 + (1 << (31 - zw))) >> (32 - zw))
    return table


def latency(stages):
    return stages + 2


def _wrap(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def _saturate(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def cordic(x, y, angle, rotate, in_w=18, angle_w=16, stages=16):
    """Vectors of signed inputs; returns (out_x, out_y, out_angle), signed."""
    x = np.asarray(x, dtype=np.int64)
    y = np.asarray(y, dtype=np.int64)
    angle = np.asarray(angle, dtype=np.int64)
    rotate = np.asarray(rotate, dtype=bool)
    zw = angle_w + Z_GUARD
    table = atan_table(angle_w, stages)

    quadrant = ((angle >> (angle_w - 1)) & 1) ^ ((angle >> (angle_w - 2)) & 1)
    flip = np.where(rotate, quadrant == 1, x < 0)
    xs = np.where(flip, -x, x) << X_GUARD
    ys = np.where(flip, -y, y) << X_GUARD
    zmask = (1 << zw) - 1
    z_rot = ((angle << Z_GUARD) ^ (flip.astype(np.int64) << (zw - 1))) & zmask
    z_vec = (flip.astype(np.int64) << (zw - 1)) & zmask
    z = np.where(rotate, z_rot, z_vec)

    for i in range(stages):
        z_neg = (z >> (zw - 1)) & 1
        ccw = np.where(rotate, z_neg == 0, ys < 0)
        xsh = xs >> i
        ysh = ys >> i
        xs, ys = np.where(ccw, xs - ysh, xs + ysh), np.where(ccw, ys + xsh, ys - xsh)
        z = np.where(ccw, z - table[i], z + table[i]) & zmask

    half = 1 << (X_GUARD - 1)
    ox = np.clip((xs + half) >> X_GUARD, -(1 << (in_w - 1)), (1 << (in_w - 1)) - 1)
    oy = np.clip((ys + half) >> X_GUARD, -(1 << (in_w - 1)), (1 << (in_w - 1)) - 1)
    oz = ((z + (1 << (Z_GUARD - 1))) & zmask) >> Z_GUARD
    oz = np.where(oz >= (1 << (angle_w - 1)), oz - (1 << angle_w), oz)
    return ox, oy, oz


def gain(stages):
    k = 1.0
    for i in range(stages):
        k *= math.sqrt(1.0 + 2.0 ** (-2 * i))
    return k
