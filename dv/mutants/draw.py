#!/usr/bin/env python3
# =============================================================================
# draw.py : draw one-line RTL faults for the mutant table
# =============================================================================
"""Lists the lines of each unit where a fault operator applies, splits them
into control and datapath lines, draws them with shuf and appends the new rows
to dv/mutants/mutants.tsv. Rows already in the table are never redrawn or
changed, so a later draw only adds rows."""

import argparse
import csv
import pathlib
import random
import re
import subprocess
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test"]

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("eq_to_ne", r" == ", " != "),
    ("ne_to_eq", r" != ", " == "),
    ("ge_to_gt", r" >= ", " > "),
    ("gt_to_ge", r" > ", " >= "),
    ("lt_to_le", r" < ", " <= "),
    ("and_to_or", r" && ", " || "),
    ("or_to_and", r" \|\| ", " && "),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("not_drop", r"!(?!=)", ""),
    ("add_to_sub", r" \+ ", " - "),
    ("sub_to_add", r" - ", " + "),
    ("band_to_bor", r" & ", " | "),
    ("bor_to_band", r" \| ", " & "),
    ("xor_to_xnor", r" \^ ", " ~^ "),
    ("shr_to_shl", r" >> ", " << "),
]

CONTROL = re.compile(
    r"\b(if|else|case)\b|state|valid|sos|eos|ready|busy|full|empty|count|cnt|"
    r"phase|first|last|lock|search|apply|pend|drop|flag|sel|start|done|hold|"
    r"push|pop|quiet|abort|_en\b|wr_|rd_|ptr|tag|seq")
SKIP = re.compile(
    r"^\s*(//|/\*|\*|`|wire\b|reg\b|localparam\b|parameter\b|input\b|output\b|"
    r"integer\b|genvar\b|module\b|endmodule|assert|cover|\$)")


def unit_files(unit, files):
    return sorted(ROOT.glob(files))


def candidates(path):
    rows = []
    in_block_comment = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        stripped = text.strip()
        if in_block_comment:
            in_block_comment = "*/" not in stripped
            continue
        if stripped.startswith("/*"):
            in_block_comment = "*/" not in stripped
            continue
        if not stripped or SKIP.match(stripped) or "lint_" in stripped:
            continue
        code = text.split("//")[0]
        for name, pattern, replacement in OPERATORS:
            match = re.search(pattern, code)
            if match:
                new = code[:match.start()] + replacement + code[match.end():]
                if "//" in text:
                    new += "//" + text.split("//", 1)[1]
                kind = "control" if CONTROL.search(code) else "datapath"
                rows.append((number, name, text, new, kind))
                break
    return rows


def shuffled(items, seed):
    with tempfile.NamedTemporaryFile() as source:
        source.write(random.Random(seed).randbytes(1 << 16))
        source.flush()
        lines = "\n".join(str(i) for i in range(len(items)))
        order = subprocess.run(["shuf", f"--random-source={source.name}"],
                               input=lines, capture_output=True, text=True,
                               check=True).stdout.split()
    return [items[int(i)] for i in order]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", action="append", required=True,
                        help="unit|glob|test|count, e.g. fft|rtl/fft/vz_*.v|test-fft|3")
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--kind", choices=("control", "datapath"),
                        help="draw only this class, to replace a row of that class")
    args = parser.parse_args()

    existing = []
    if TABLE.exists():
        with TABLE.open() as handle:
            existing = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in existing}
    next_id = max([int(row["id"]) for row in existing], default=0) + 1
    rows = []

    for spec in args.unit:
        unit, files, test, count = spec.split("|")
        count = int(count)
        pool = {"control": [], "datapath": []}
        for path in unit_files(unit, files):
            rel = str(path.relative_to(ROOT))
            for number, name, old, new, kind in candidates(path):
                if (rel, str(number)) not in taken:
                    pool[kind].append((rel, number, name, old, new))
        control = shuffled(pool["control"], f"{args.seed}-{unit}-control")
        datapath = shuffled(pool["datapath"], f"{args.seed}-{unit}-datapath")
        want_control = (count + 1) // 2
        if args.kind:
            want_control = count if args.kind == "control" else 0
        picks = [("control", item) for item in control[:want_control]]
        picks += [("datapath", item) for item in datapath[:count - len(picks)]]
        if len(picks) < count and args.kind != "datapath":
            picks += [("control", item) for item in control[want_control:want_control + count - len(picks)]]
        for kind, (rel, number, name, old, new) in picks:
            rows.append({"id": next_id, "unit": unit, "class": kind, "file": rel,
                         "line": number, "operator": name, "old": old.strip(),
                         "new": new.strip(), "test": test})
            next_id += 1

    write_header = not TABLE.exists()
    with TABLE.open("a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        if write_header:
            writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows)} rows added to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
