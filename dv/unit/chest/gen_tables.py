#!/usr/bin/env python3
# =============================================================================
# gen_tables.py : writes the estimator's constant tables
# =============================================================================

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from vzmodel import chest  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[3]

TEMPLATE = """// =============================================================================
// {name}.v : {title}
// =============================================================================

module {name} (
  input  wire [{aw}:0] addr,
  output reg  [{dw}:0] data
);

  always @(*) begin
    case (addr)
{rows}
      default: data = {dwp1}'d{default};
    endcase
  end

endmodule
"""


def write(name, title, values, addr_w, data_w, default, radix="d"):
    digits = (data_w + 3) // 4
    rows = "\n".join(f"      {addr_w}'d{i:<4d}: data = {data_w}'h{int(v):0{digits}X};"
                     if radix == "h" else f"      {addr_w}'d{i:<4d}: data = {data_w}'d{int(v)};"
                     for i, v in (values.items() if isinstance(values, dict)
                                  else enumerate(values)))
    text = TEMPLATE.format(name=name, title=title, aw=addr_w - 1, dw=data_w - 1,
                           dwp1=data_w, rows=rows, default=default)
    (ROOT / "rtl" / "chest" / f"{name}.v").write_text(text)


def main():
    write("vz_chest_sinrom", "quarter-wave sine table", chest.SIN_T, 9, 17, 0)
    write("vz_chest_logrom", "log2 fraction table", chest.LOG_T, 6, 10, 0)
    write("vz_chest_exprom", "exp2 fraction table", chest.EXP_T, 6, 16, 0)
    # round(2^25/(512 + i)) for the rate conversion, i = 512·L/N
    write("vz_chest_rcprom", "prefix reciprocal table, written by gen_tables.py",
          [((1 << 26) + 512 + i) // (2 * (512 + i)) for i in range(129)], 8, 17, 0)
    # Four 18-bit two's complement weights a row, the leftmost tap highest.
    # Only addresses the interpolator forms are listed: f below G, and no
    # item at subcarrier 0.
    rows = {}
    for kind in range(len(chest.STENCILS)):
        for lg in (1, 2, 3):
            for f in range(1 << lg):
                if kind == 5 and f == 0:
                    continue
                index = (kind << 5) | ((lg - 1) << 3) | f
                rows[index] = sum((int(w) & 0x3FFFF) << (18 * (3 - t))
                                  for t, w in enumerate(chest.WEIGHT_T[index]))
    write("vz_chest_wtrom", "interpolation weights, written by gen_tables.py", rows, 8, 72,
          0, radix="h")


if __name__ == "__main__":
    main()
