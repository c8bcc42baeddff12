#!/usr/bin/env python3
# =============================================================================
# gen_dcwin_tables.py : writes the window DC removal tables
# =============================================================================
"""Writes vz_input_dcrom.v beside this script, and gives the same tables and
the fixed-point steps that use them to the DC study.

GAIN[i]  = round(2^12·pi / (K·sin(pi·(2i + 1)/1024))), i = 32..255, 16 bits
WEIGHT[j] = round(2^22 / m_j²), j = 0..63, 23 bits
RECIP[j]  = round(2^16 / m_j), j = 0..63, 17 bits

with m_j = 1 + (2j + 1)/128 and K the gain of the 14-iteration rotator."""

import math
import pathlib

ROT_W = 26
ROT_STAGES = 14
GAIN_FRAC = 12
GAIN_FIRST = 32
GAIN_LAST = 255
WEIGHT_FRAC = 22
MU_FRAC = 16
MANT_BITS = 6


def rotator_gain():
    k = 1.0
    for i in range(ROT_STAGES):
        k *= math.sqrt(1.0 + 2.0 ** (-2 * i))
    return k


def mantissa(j):
    return 1.0 + (2 * j + 1) / 2 ** (MANT_BITS + 1)


GAIN = [int(round(2 ** GAIN_FRAC * math.pi / (rotator_gain() * math.sin(math.pi * (2 * i + 1) / 1024))))
        for i in range(GAIN_FIRST, GAIN_LAST + 1)]
GAIN_SMALL = int(round(2 ** GAIN_FRAC / rotator_gain()))
WEIGHT = [int(round(2 ** WEIGHT_FRAC / mantissa(j) ** 2)) for j in range(1 << MANT_BITS)]
RECIP = [int(round(2 ** MU_FRAC / mantissa(j))) for j in range(1 << MANT_BITS)]


# -----------------------------------------------------------------------------
# Steps that use the tables
# -----------------------------------------------------------------------------
def loop_gain(e10):
    """Signed gain 1/(K·h), Q6.12, for |eps|·1024 = e10, or None where the
    window gives no update."""
    whole, frac = e10 >> 10, e10 & 1023
    index = min(frac, 1023 - frac) >> 1
    if whole >= 4:
        return None
    if index < GAIN_FIRST:
        if whole or frac >= 512:
            return None
        return GAIN_SMALL
    gain = (e10 * GAIN[index - GAIN_FIRST]) >> 10
    return -gain if whole & 1 else gain


def weight(gain):
    """Weight v = 1/G², Q2.22, from the gain magnitude G (Q6.12)."""
    top = gain.bit_length() - 1
    j = (gain >> (top - MANT_BITS)) & ((1 << MANT_BITS) - 1)
    if top < GAIN_FRAC:
        return WEIGHT[j] << (2 * (GAIN_FRAC - top))
    return WEIGHT[j] >> (2 * (top - GAIN_FRAC))


def gain_mu(v, total):
    """mu = v / Wt, Q1.16, at most 1."""
    top = total.bit_length() - 1
    j = (total >> (top - MANT_BITS)) & ((1 << MANT_BITS) - 1)
    return min(1 << MU_FRAC, (v * RECIP[j]) >> top)


# -----------------------------------------------------------------------------
# Verilog
# -----------------------------------------------------------------------------
def packed(name, width, values, per_line=8):
    """A localparam holding entry a at bits a*width +: width, last entry first."""
    count = len(values)
    lines = [f"  localparam [{count}*{width}-1:0] {name} = {{"]
    words = [f"{width}'d{v}" for v in reversed(values)]
    for start in range(0, count, per_line):
        chunk = ", ".join(words[start:start + per_line])
        tail = "," if start + per_line < count else ""
        lines.append(f"    {chunk}{tail}")
    lines.append("  };")
    return lines


def main():
    rule = "// " + "=" * 77
    gain_full = [0] * GAIN_FIRST + list(GAIN)
    assert len(gain_full) == 256
    lines = [
        rule,
        "// vz_input_dcrom.v : window DC removal tables (written by gen_dcwin_tables.py)",
        rule,
        "",
        "module vz_input_dcrom (",
        "  input  wire [7:0]  gain_addr,",
        "  input  wire [5:0]  weight_addr,",
        "  input  wire [5:0]  recip_addr,",
        "  output wire [15:0] gain_value,",
        "  output wire [22:0] weight_value,",
        "  output wire [16:0] recip_value",
        ");",
        "",
        f"  // Gain entries below {GAIN_FIRST} are 0",
    ]
    lines += packed("GAIN_TABLE", 16, gain_full)
    lines += [""]
    lines += packed("WEIGHT_TABLE", 23, list(WEIGHT))
    lines += [""]
    lines += packed("RECIP_TABLE", 17, list(RECIP))
    lines += [
        "",
        "  assign gain_value   = GAIN_TABLE[gain_addr*16 +: 16];",
        "  assign weight_value = WEIGHT_TABLE[weight_addr*23 +: 23];",
        "  assign recip_value  = RECIP_TABLE[recip_addr*17 +: 17];",
        "",
        "endmodule",
        "",
    ]
    out = pathlib.Path(__file__).resolve().parent / "vz_input_dcrom.v"
    out.write_text("\n".join(lines))


if __name__ == "__main__":
    main()
