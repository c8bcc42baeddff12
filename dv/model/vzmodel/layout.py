# =============================================================================
# layout.py : descriptor layout read from the RTL include files
# =============================================================================

import pathlib
import re

INCLUDE = pathlib.Path(__file__).resolve().parents[3] / "rtl" / "include"

# -----------------------------------------------------------------------------
# Include files
# -----------------------------------------------------------------------------
_LITERAL = re.compile(r"(\d*)'([sS]?)([hHdDbBoO])([0-9a-fA-F_xXzZ]+)")
_BASES = {"h": 16, "d": 10, "b": 2, "o": 8}


def _python_expr(text, values):
    text = _LITERAL.sub(lambda m: str(int(m.group(4).replace("_", ""),
                                          _BASES[m.group(3).lower()])), text)
    text = re.sub(r"`(\w+)", lambda m: str(values[m.group(1)]), text)
    text = re.sub(r"\b([A-Za-z_]\w*)\b",
                  lambda m: str(values[m.group(1)]) if m.group(1) in values else m.group(1),
                  text)
    return text.replace("/", "//")


def read_includes(names=("vz_ports.vh", "vz_defs.vh", "vz_desc.vh")):
    """Values of every `define and localparam in the named include files."""
    values = {}
    for name in names:
        path = INCLUDE / name
        if not path.exists():
            continue
        text = re.sub(r"//[^\n]*", "", path.read_text())
        for macro, value in re.findall(r"`define[ \t]+(\w+)[ \t]*([^\n]*)", text):
            try:
                values[macro] = eval(_python_expr(value.strip(), values), {"__builtins__": {}})
            except (NameError, SyntaxError, KeyError):
                pass
        for name_, expr in re.findall(r"localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);",
                                      text):
            values[name_] = eval(_python_expr(" ".join(expr.split()), values),
                                 {"__builtins__": {}})
    return values


HDL = read_includes()

# -----------------------------------------------------------------------------
# Descriptor fields
# -----------------------------------------------------------------------------
DESC_W = HDL["DESC_W"]
DESC_FIELDS = {
    "seq":    (HDL["DESC_SEQ_LSB"],   HDL["SEQ_W"]),
    "frame":  (HDL["DESC_FRAME_LSB"], HDL["FRAME_W"]),
    "sym":    (HDL["DESC_SYM_LSB"],   HDL["SYMIDX_W"]),
    "tag":    (HDL["DESC_TAG_LSB"],   HDL["TAG_W"]),
    "n_code": (HDL["DESC_N_LSB"],     HDL["NCODE_W"]),
    "l_code": (HDL["DESC_L_LSB"],     HDL["LCODE_W"]),
    "b_code": (HDL["DESC_B_LSB"],     HDL["BCODE_W"]),
    "d_code": (HDL["DESC_D_LSB"],     HDL["DCODE_W"]),
    "m_code": (HDL["DESC_M_LSB"],     HDL["MCODE_W"]),
    "k":      (HDL["DESC_K_LSB"],     HDL["KDATA_W"]),
    "move":   (HDL["DESC_MOVE_LSB"],  HDL["DESC_MOVE_W"]),
    "flags":  (HDL["DESC_FLAG_LSB"],  HDL["DESC_FLAG_W"]),
    "bexp":   (HDL["DESC_BEXP_LSB"],  HDL["DESC_BEXP_W"]),
}
FLAG_FFT_SAT = HDL["FLAG_FFT_SAT"]
FLAG_ABORT = HDL["FLAG_ABORT"]


def field_mask(name):
    lsb, width = DESC_FIELDS[name]
    return ((1 << width) - 1) << lsb


def field_get(desc, name):
    lsb, width = DESC_FIELDS[name]
    return (int(desc) >> lsb) & ((1 << width) - 1)


def field_set(desc, name, value):
    lsb, width = DESC_FIELDS[name]
    return (int(desc) & ~field_mask(name)) | ((int(value) & ((1 << width) - 1)) << lsb)


def flag_bit(flag):
    return 1 << (DESC_FIELDS["flags"][0] + flag)


def desc_pack(**fields):
    desc = 0
    for name, value in fields.items():
        desc = field_set(desc, name, value)
    return desc
