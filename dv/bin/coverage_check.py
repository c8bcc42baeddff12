#!/usr/bin/env python3
# =============================================================================
# coverage_check.py : exclusions and cover points on merged coverage data
# =============================================================================

import argparse
import csv
import pathlib
import re
import subprocess
import sys

MINIMUM = 90.0
KINDS = ("line", "branch")


def parse_point(line):
    """Fields and count of one data line, or None for a header line."""
    match = re.match(r"C '(.*)' (\d+)$", line)
    if not match:
        return None
    fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
    return fields, int(match.group(2))


def load_waivers(path, errors):
    waivers = []
    with open(path) as handle:
        rows = [r for r in csv.reader(handle, delimiter="\t") if r and not r[0].startswith("#")]
    for row in rows:
        if len(row) != 3 or not row[2].strip():
            errors.append(f"exclusion row without a file, range and reason: {row}")
            continue
        span, _, kind = row[1].partition(":")
        first, _, last = span.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            errors.append(f"exclusion range not understood: {row[1]}")
            continue
        waivers.append(dict(file=row[0], first=int(first), last=int(last or first),
                            kind=kind, reason=row[2], matched=0))
    return waivers


def waiver_of(waivers, file, line, comment):
    for waiver in waivers:
        if (waiver["file"] == file and waiver["first"] <= line <= waiver["last"]
                and waiver["kind"] in ("", comment)):
            return waiver
    return None


def summary(dat, kind, errors):
    """Percent, hit and total of one point type, as verilator_coverage gives them."""
    done = subprocess.run(["verilator_coverage", "--filter-type", kind, "--report", "summary",
                           str(dat)], capture_output=True, text=True)
    match = re.search(rf"^\s*{kind}\s*:\s*([\d.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)",
                      done.stdout, re.M)
    if done.returncode != 0 or not match:
        errors.append(f"no {kind} summary from verilator_coverage (exit {done.returncode})")
        return None
    return float(match.group(1)), int(match.group(2)), int(match.group(3))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--data", required=True, help="merged coverage.dat")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--points", required=True, help="cover point list")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    root = pathlib.Path(args.root).resolve()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    errors = []
    waivers = load_waivers(args.waivers, errors)

    # Design points only, exclusions removed
    kept = []
    user = {}
    for text in pathlib.Path(args.data).read_text(errors="replace").splitlines():
        point = parse_point(text)
        if point is None:
            continue
        fields, count = point
        kind = fields.get("t", "")
        if kind == "user":
            name = fields.get("o", "").split(".")[-1]
            user[name] = user.get(name, 0) + count
            continue
        path = pathlib.Path(fields.get("f", "")).resolve()
        if kind not in KINDS or not path.is_relative_to(root / "rtl"):
            continue
        file = str(path.relative_to(root))
        if file.startswith("rtl/macros/"):
            continue
        waiver = waiver_of(waivers, file, int(fields.get("l", 0)), fields.get("o", ""))
        if waiver is not None:
            waiver["matched"] += 1
            if count:
                errors.append(f"exclusion {file}:{fields.get('l')} {fields.get('o')} was hit "
                              f"{count} times")
            continue
        kept.append(text)
    for waiver in waivers:
        if not waiver["matched"]:
            errors.append(f"exclusion {waiver['file']}:{waiver['first']} matches no point")

    filtered = out / "filtered.dat"
    filtered.write_text("# SystemC::Coverage-3\n" + "\n".join(kept) + "\n")

    # Figures
    lines = [f"design points kept {len(kept)}, "
             f"excluded {sum(w['matched'] for w in waivers)} by {len(waivers)} rows"]
    for kind in KINDS:
        figure = summary(filtered, kind, errors)
        if figure is None:
            continue
        percent, hit, total = figure
        lines.append(f"{kind:<7} {percent:5.1f} % ({hit} / {total})")
        if percent < MINIMUM:
            errors.append(f"{kind} coverage {percent:.1f} % is below {MINIMUM:.0f} %")

    # Cover points
    hits = []
    misses = []
    with open(args.points) as handle:
        plan = [r for r in csv.reader(handle, delimiter="\t") if r and not r[0].startswith("#")]
    for name, event in plan:
        if name not in user:
            errors.append(f"cover point {name} has no coverage data")
            lines.append(f"cover {name:<16} not measured  {event}")
        elif user[name]:
            hits.append(name)
            lines.append(f"cover {name:<16} hit {user[name]:>9}  {event}")
        else:
            misses.append(name)
            lines.append(f"cover {name:<16} missed         {event}")
    lines.append(f"cover points hit {len(hits)} of {len(plan)}"
                 + (f", missed: {' '.join(misses)}" if misses else ""))

    lines += [f"FAIL {e}" for e in errors]
    lines.append("coverage: " + ("fail" if errors else "pass"))
    (out / "report.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
