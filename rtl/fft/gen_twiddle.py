#!/usr/bin/env python3
# =============================================================================
# gen_twiddle.py : writes the FFT twiddle octant ROM
# =============================================================================
"""Writes vz_fft_twiddle_rom.v beside this script.

The ROM holds cos and sin of 2*pi*r/4096 for r = 0..512, rounded to the
nearest multiple of 2^-16, as 18-bit two's complement words."""

import math
import pathlib

FRAC = 16
LOG2_SIZE = 12
OCTANT = 2 ** (LOG2_SIZE - 3)
WIDTH = 18


def entries():
    for r in range(OCTANT + 1):
        angle = 2.0 * math.pi * r / 2 ** LOG2_SIZE
        cos_value = int(math.floor(math.cos(angle) * 2 ** FRAC + 0.5))
        sin_value = int(math.floor(math.sin(angle) * 2 ** FRAC + 0.5))
        yield r, cos_value, sin_value


def main():
    rule = "// " + "=" * 77
    lines = [
        rule,
        "// vz_fft_twiddle_rom.v : twiddle octant ROM (written by gen_twiddle.py)",
        rule,
        "",
        "module vz_fft_twiddle_rom (",
        "  input  wire [9:0]  addr,",
        f"  output reg  [{WIDTH - 1}:0] cos_value,",
        f"  output reg  [{WIDTH - 1}:0] sin_value",
        ");",
        "",
        "  always @(*) begin",
        "    case (addr)",
    ]
    for r, cos_value, sin_value in entries():
        lines.append(f"      10'd{r:<4d}: begin cos_value = {WIDTH}'d{cos_value:<6d}; "
                     f"sin_value = {WIDTH}'d{sin_value:<6d}; end")
    lines += [
        f"      default:   begin cos_value = {WIDTH}'d0;      sin_value = {WIDTH}'d0;      end",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    out = pathlib.Path(__file__).resolve().parent / "vz_fft_twiddle_rom.v"
    out.write_text("\n".join(lines))


if __name__ == "__main__":
    main()
