#!/usr/bin/env python3
# =============================================================================
# regmap_check.py : software header against the RTL register map
# =============================================================================
"""Compares sw/vz_ofdmrx_regs.h with rtl/include/vz_regmap.vh (and the event
and code constants of vz_events.vh and vz_defs.vh). Prints every mismatch and
exits 1 when there is one. The test module calls check() as one of its tests.

Name pairs: RA_X and VZ_X_OFFSET, RS_X and VZ_X_STRIDE, RN_X and VZ_X_COUNT,
RF_X_LSB and VZ_X_SHIFT, RF_X_LSB with RF_X_W and VZ_X_MASK, RV_X and
VZ_X_RESET, RC_X and VZ_X, EV_X and VZ_EV_X, the configuration codes
(NCODE_ and the like) and VZ_ with the same name."""

import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
INCLUDE = ROOT / "rtl" / "include"
HEADER = ROOT / "sw" / "vz_ofdmrx_regs.h"

CODE_PREFIXES = ("NCODE_", "BCODE_", "DCODE_", "MCODE_")


# -----------------------------------------------------------------------------
# Verilog constants
# -----------------------------------------------------------------------------
def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def read_verilog(paths):
    """Returns (macros, localparams) as name -> expression text."""
    macros, params = {}, {}
    for path in paths:
        text = strip_comments(path.read_text())
        for match in re.finditer(r"`define\s+(\w+)\s+([^\n]+)", text):
            macros[match.group(1)] = match.group(2).strip()
        for match in re.finditer(
                r"localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);", text):
            params[match.group(1)] = " ".join(match.group(2).split())
    return macros, params


LITERAL = re.compile(r"(\d+)?\s*'\s*([hHdDbBoO])\s*([0-9a-fA-F_xXzZ]+)")


class Evaluator:
    def __init__(self, macros, params):
        self.macros = macros
        self.params = params
        self.cache = {}

    def value(self, name, depth=0):
        if name in self.cache:
            return self.cache[name]
        if depth > 50 or name not in self.params:
            raise KeyError(name)
        result = self.expr(self.params[name], depth + 1)
        self.cache[name] = result
        return result

    def expr(self, text, depth=0):
        def literal(match):
            base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(2).lower()]
            value = int(match.group(3).replace("_", ""), base)
            if match.group(1):
                value &= (1 << int(match.group(1))) - 1
            return str(value)

        text = re.sub(r"`(\w+)", lambda m: "(" + self.macros[m.group(1)] + ")", text)
        text = LITERAL.sub(literal, text)
        text = re.sub(r"\b(\d[\d_]*)\b", lambda m: m.group(1).replace("_", ""), text)
        text = re.sub(r"\b([A-Za-z_]\w*)\b",
                      lambda m: str(self.value(m.group(1), depth)), text)
        if not re.fullmatch(r"[\d\s()+\-*/<>|&~^]*", text):
            raise ValueError(f"cannot evaluate '{text}'")
        return int(eval(text.replace("/", "//"), {"__builtins__": {}}, {}))


# -----------------------------------------------------------------------------
# C header
# -----------------------------------------------------------------------------
def read_header(path):
    defines = {}
    text = strip_comments(path.read_text())
    for match in re.finditer(r"#define\s+(\w+)(\([^)]*\))?[ \t]*([^\n]*)", text):
        name, args, value = match.group(1), match.group(2), match.group(3).strip()
        if args or not value:
            continue
        number = re.fullmatch(r"(0[xX][0-9a-fA-F]+|\d+)[uUlL]*", value)
        if not number:
            raise ValueError(f"{name}: value '{value}' is not a plain number")
        defines[name] = int(number.group(1), 0)
    return defines


# -----------------------------------------------------------------------------
# Comparison
# -----------------------------------------------------------------------------
def expected_header(evaluator):
    """Header names and values implied by the RTL constants."""
    want = {}
    params = evaluator.params

    def put(name, value, source):
        want[name] = (value, source)

    for name in params:
        if name.startswith("RA_"):
            put(f"VZ_{name[3:]}_OFFSET", evaluator.value(name), name)
        elif name.startswith("RS_"):
            put(f"VZ_{name[3:]}_STRIDE", evaluator.value(name), name)
        elif name.startswith("RN_"):
            put(f"VZ_{name[3:]}_COUNT", evaluator.value(name), name)
        elif name.startswith("RV_"):
            put(f"VZ_{name[3:]}_RESET", evaluator.value(name), name)
        elif name.startswith("RC_"):
            put(f"VZ_{name[3:]}", evaluator.value(name), name)
        elif name.startswith("RF_") and name.endswith("_LSB"):
            field = name[3:-4]
            lsb = evaluator.value(name)
            width = evaluator.value(f"RF_{field}_W")
            put(f"VZ_{field}_SHIFT", lsb, name)
            put(f"VZ_{field}_MASK", ((1 << width) - 1) << lsb, f"RF_{field}_W")
        elif name.startswith("EV_"):
            put(f"VZ_{name}", evaluator.value(name), name)
        elif name.startswith(CODE_PREFIXES) and not name.endswith("_W"):
            put(f"VZ_{name}", evaluator.value(name), name)
    return want


def consistency(evaluator):
    """Internal rules of the RTL map that the header check relies on."""
    problems = []
    value = evaluator.value
    params = evaluator.params

    # field pairs
    for name in params:
        if name.startswith("RF_") and name.endswith("_W"):
            if f"{name[:-2]}_LSB" not in params:
                problems.append(f"{name} has no _LSB partner")

    # reset words of the configuration follow the defaults of vz_defs.vh
    cfg0 = ((value("CFG_DEF_N") << value("RF_CFG0_N_LSB")) |
            (value("CFG_DEF_B") << value("RF_CFG0_B_LSB")) |
            (value("CFG_DEF_D") << value("RF_CFG0_D_LSB")) |
            (value("CFG_DEF_M") << value("RF_CFG0_MOD_LSB")))
    cfg1 = ((value("CFG_DEF_L") << value("RF_CFG1_L_LSB")) |
            (value("CFG_DEF_K") << value("RF_CFG1_K_LSB")))
    if value("RV_CFG0") != cfg0:
        problems.append(f"RV_CFG0 = {value('RV_CFG0'):#x}, CFG_DEF_* give {cfg0:#x}")
    if value("RV_CFG1") != cfg1:
        problems.append(f"RV_CFG1 = {value('RV_CFG1'):#x}, CFG_DEF_* give {cfg1:#x}")

    # offsets are word aligned and never shared
    words = {}
    for name in params:
        if not name.startswith("RA_"):
            continue
        base = value(name)
        count = value(f"RN_{name[3:]}") if f"RN_{name[3:]}" in params else 1
        stride = value(f"RS_{name[3:]}") if f"RS_{name[3:]}" in params else 4
        for index in range(count):
            offset = base + index * stride
            if offset % 4:
                problems.append(f"{name} word {index} at {offset:#x} is not aligned")
            if offset in words:
                problems.append(f"{name} word {index} overlaps {words[offset]} at {offset:#x}")
            words[offset] = name
    return problems


def check(verbose=True):
    """Returns the list of mismatches (empty when header and RTL agree)."""
    paths = [INCLUDE / "vz_ports.vh", INCLUDE / "vz_defs.vh",
             INCLUDE / "vz_events.vh", INCLUDE / "vz_regmap.vh"]
    macros, params = read_verilog(paths)
    evaluator = Evaluator(macros, params)
    header = read_header(HEADER)

    problems = consistency(evaluator)
    want = expected_header(evaluator)
    for name, (value, source) in sorted(want.items()):
        if name not in header:
            problems.append(f"{name} missing in header (from {source} = {value:#x})")
        elif header[name] != value:
            problems.append(f"{name} = {header[name]:#x} in header, "
                            f"{source} gives {value:#x}")
    for name in sorted(header):
        if name not in want and name != "VZ_OFDMRX_REGS_H":
            problems.append(f"{name} in header has no RTL constant")

    if verbose:
        for problem in problems:
            print(f"MISMATCH {problem}")
        print(f"regmap check: {len(want)} constants compared, {len(problems)} mismatches")
    return problems


if __name__ == "__main__":
    sys.exit(1 if check() else 0)
