#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : RTL line, branch and cover-point figures
# =============================================================================
"""Reads merged Verilator coverage data and judges it.

Lines are the source lines named by the line sets of Verilator's ``line`` and
``branch`` points. A line is covered when at least one of those points was
hit. Branches are Verilator's ``branch`` points (if and else arms, then and
else of the conditional operator) and the ``line`` points whose comment is
``if``, ``else``, ``elsif`` or ``case`` (case items, and the arms of
if ... else if chains, which Verilator files under the line type). A branch is
covered when it was hit in at least one instance. Toggle points are not
counted. Only files below rtl/ count, except rtl/macros/, which holds the
simulation models of the memory macros.

A waiver row is a file, a line or range, and a reason, separated by tabs.
The range may name a branch kind (``29:cond_then``) to exclude that branch
alone where several share a line.

The check fails when the total line or branch coverage is below the target,
when a run is missing or failed, when an RTL file has no coverage data, when
a waiver row is malformed, matches nothing or excludes code that was hit, and
when a cover point of the test plan is missing, not measured or not hit.
"""

import argparse
import collections
import functools
import pathlib
import re
import sys

TARGET = 90.0

LINE_COMMENTS = {"block", "if", "else", "elsif", "case"}
BRANCH_COMMENTS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
MACRO_FOLDER = "rtl/macros/"


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
class Point:
    def __init__(self, file, line, column, kind, comment, lines):
        self.file = file
        self.line = line
        self.column = column
        self.kind = kind
        self.comment = comment
        self.lines = lines
        self.count = 0
        self.waiver = None

    @property
    def is_branch(self):
        return self.kind == "branch" or (self.kind == "line" and self.comment != "block")

    def label(self):
        return f"{self.line}:{self.comment}"


def parse_line_set(text):
    lines = set()
    for part in text.split(","):
        part = part.strip()
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


@functools.lru_cache(maxsize=None)
def relative(path, root):
    path = pathlib.Path(path)
    if path.is_absolute():
        try:
            return path.resolve().relative_to(root).as_posix()
        except ValueError:
            return path.as_posix()
    return path.as_posix()


def read_data(path, root):
    """Points of the data file, merged over instances, and any format problem."""
    points = {}
    seen = set()
    instances = collections.Counter()
    users = collections.Counter()
    bins = collections.defaultdict(dict)
    problems = []
    for text in path.read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        key, _, count = text[3:].rpartition("' ")
        fields = {}
        for item in key.split("\x01"):
            name, sep, value = item.partition("\x02")
            if sep:
                fields[name] = value
        count = int(count)
        kind = fields.get("t", "")
        seen.add(relative(fields.get("f", ""), root))
        if kind == "user":
            users[fields.get("o", "")] += count
            continue
        if kind == "covergroup":
            group = fields.get("page", "").partition("/")[2]
            name = fields.get("h", fields.get("bin", ""))
            bins[group][name] = bins[group].get(name, 0) + count
            continue
        if kind not in ("line", "branch"):
            continue
        file = relative(fields.get("f", ""), root)
        if not is_rtl(file):
            continue
        # A point kind this script does not know would be counted wrongly
        comment = fields.get("o", "")
        allowed = LINE_COMMENTS if kind == "line" else BRANCH_COMMENTS
        if comment not in allowed:
            problems.append(f"unknown {kind} point comment '{comment}' at {file}:{fields.get('l')}")
            continue
        instances["points"] += 1
        instances["hit"] += count > 0
        ident = (file, int(fields.get("l", 0)), fields.get("n", ""), kind, comment)
        if ident not in points:
            points[ident] = Point(file, ident[1], ident[2], kind, comment,
                                  parse_line_set(fields.get("S", "")))
        points[ident].count += count
    return list(points.values()), seen, instances, users, bins, problems


def is_rtl(file):
    return file.startswith("rtl/") and not file.startswith(MACRO_FOLDER)


# -----------------------------------------------------------------------------
# Waivers
# -----------------------------------------------------------------------------
class Waiver:
    def __init__(self, row, file, first, last, comment, reason):
        self.row = row
        self.file = file
        self.first = first
        self.last = last
        self.comment = comment
        self.reason = reason
        self.points = 0
        self.lines = 0

    def matches(self, point):
        return (point.file == self.file and self.first <= point.line <= self.last
                and self.comment in ("", point.comment))

    def holds_line(self, file, line):
        return not self.comment and file == self.file and self.first <= line <= self.last

    def name(self):
        span = f"{self.first}" if self.first == self.last else f"{self.first}-{self.last}"
        return f"{self.file}:{span}" + (f":{self.comment}" if self.comment else "")


def read_waivers(path, root):
    waivers, problems = [], []
    if not path.exists():
        return waivers, [f"waiver file {path} is missing"]
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        cells = [cell.strip() for cell in text.split("\t")]
        where = f"{path.name} row {number}"
        if len(cells) < 3 or not cells[2]:
            problems.append(f"{where}: needs file, line or range, and a reason")
            continue
        if len(cells) > 3:
            problems.append(f"{where}: more than three tab-separated fields")
            continue
        file, span, reason = cells
        match = re.fullmatch(r"(\d+)(?:-(\d+))?(?::(\w+))?", span)
        if not match:
            problems.append(f"{where}: '{span}' is not a line or range")
            continue
        first = int(match.group(1))
        last = int(match.group(2) or first)
        comment = match.group(3) or ""
        if last < first:
            problems.append(f"{where}: range {span} runs backwards")
            continue
        if comment and comment not in BRANCH_COMMENTS:
            problems.append(f"{where}: '{comment}' is not a branch kind")
            continue
        if not is_rtl(file) or not (root / file).exists():
            problems.append(f"{where}: {file} is not an RTL file of the repository")
            continue
        waivers.append(Waiver(number, file, first, last, comment, reason))
    return waivers, problems


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
class Figures:
    def __init__(self):
        self.lines = 0
        self.lines_hit = 0
        self.branches = 0
        self.branches_hit = 0
        self.lines_waived = 0
        self.branches_waived = 0

    def add(self, other):
        for name in vars(self):
            setattr(self, name, getattr(self, name) + getattr(other, name))

    @staticmethod
    def percent(hit, total):
        return 100.0 * hit / total if total else None

    def line_percent(self):
        return self.percent(self.lines_hit, self.lines)

    def branch_percent(self):
        return self.percent(self.branches_hit, self.branches)

    def row(self, name):
        return (f"{name:<34} {self.lines_hit:>6} {self.lines:>6} {show(self.line_percent()):>6}"
                f" {self.branches_hit:>6} {self.branches:>6} {show(self.branch_percent()):>6}"
                f" {self.lines_waived:>5} {self.branches_waived:>5}")


def show(percent):
    return "-" if percent is None else f"{percent:.1f}"


def below_target(percent):
    return percent is not None and percent < TARGET


def ranges(numbers):
    numbers = sorted(numbers)
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in spans)


def measure(points, waivers, problems):
    """Per-file figures and the uncovered lines and branches of each file.

    A waived point is left out of the branches. A line is left out when a
    waiver's range holds it without naming a branch kind, or when every point
    attached to it is waived. Waived code that was hit fails the check.
    """
    attached = collections.defaultdict(lambda: collections.defaultdict(list))
    for point in points:
        point.waiver = next((w for w in waivers if w.matches(point)), None)
        if point.waiver:
            point.waiver.points += point.is_branch
            if point.count:
                problems.append(f"waiver {point.waiver.name()} excludes "
                                f"{point.file}:{point.label()}, which was hit")
        for line in point.lines:
            attached[point.file][line].append(point)

    figures, missed_lines, missed_branches = {}, {}, {}
    for file in sorted(attached.keys() | {p.file for p in points}):
        result = Figures()
        missed = []
        for line, owners in sorted(attached[file].items()):
            hit = any(p.count for p in owners)
            waiver = next((w for w in waivers if w.holds_line(file, line)), None)
            if not waiver and all(p.waiver for p in owners):
                waiver = owners[0].waiver
            if waiver:
                waiver.lines += 1
                result.lines_waived += 1
                if hit:
                    problems.append(f"waiver {waiver.name()} excludes line {line}, "
                                    f"which was hit")
                continue
            result.lines += 1
            result.lines_hit += hit
            if not hit:
                missed.append(line)
        branches = []
        for point in points:
            if point.file != file or not point.is_branch:
                continue
            if point.waiver:
                result.branches_waived += 1
                continue
            result.branches += 1
            result.branches_hit += point.count > 0
            if not point.count:
                branches.append(point)
        figures[file] = result
        missed_lines[file] = missed
        missed_branches[file] = sorted(branches, key=lambda p: (p.line, p.column))
    return figures, missed_lines, missed_branches


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
def check_units(units, problems):
    notes = []
    for unit_dir in units:
        unit_dir = pathlib.Path(unit_dir)
        unit = unit_dir.name
        runs_file = unit_dir / "runs.txt"
        if not runs_file.exists() or not runs_file.read_text().split():
            problems.append(f"{unit}: list of runs missing ({runs_file})")
            continue
        runs = runs_file.read_text().split()
        rc_file = unit_dir / "unit.rc"
        rc = rc_file.read_text().strip() if rc_file.exists() else "missing"
        if rc != "0":
            problems.append(f"{unit}: tests failed or did not run (exit {rc}, "
                            f"see {unit_dir / 'unit.log'})")
        present = []
        for run in runs:
            data = unit_dir / f"verilator_{run}" / "coverage.dat"
            if data.exists():
                present.append(run)
            else:
                problems.append(f"{unit}/{run}: no coverage data ({data})")
        notes.append(f"{unit:<8} runs {' '.join(runs):<40} data from "
                     f"{' '.join(present) if present else 'none'}, exit {rc}")
    return notes


# -----------------------------------------------------------------------------
# Cover points of the test plan
# -----------------------------------------------------------------------------
def plan_cover_points(path):
    """First column of the table in the plan's Cover Points section."""
    text = path.read_text().splitlines()
    names = []
    start = None
    for index in range(len(text) - 1):
        if text[index].strip() == "Cover Points" and re.fullmatch(r"[=\-~^]+", text[index + 1].strip()):
            start = index + 2
            break
    if start is None:
        return names
    borders = []
    for index in range(start, len(text)):
        line = text[index]
        if index + 1 < len(text) and line.strip() and re.fullmatch(r"[=\-~^]{3,}", text[index + 1].strip()) \
                and not re.fullmatch(r"[= ]+", line):
            break
        if line.strip() and re.fullmatch(r"=+( +=+)+", line.rstrip()):
            borders.append(index)
            if len(borders) == 3:
                break
    if len(borders) < 3:
        return names
    width = len(text[borders[0]].split(" ")[0])
    for line in text[borders[1] + 1:borders[2]]:
        name = line[:width].strip()
        if name:
            names.append(name.strip("`"))
    return names


def sva_cover_points(folder):
    found = {}
    for path in sorted(folder.glob("*.sv")):
        source = path.read_text(errors="replace")
        for match in re.finditer(r"\b(\w+)\s*:\s*cover\s+property\b", source):
            found.setdefault(match.group(1), (path.name, "cover property"))
        for match in re.finditer(r"\bcovergroup\s+(\w+)", source):
            found.setdefault(match.group(1), (path.name, "covergroup"))
    return found


def judge_cover_points(plan, sva, users, bins, problems):
    rows = []
    for name in plan:
        if name not in sva:
            rows.append((name, "-", "missing from dv/sva"))
            problems.append(f"cover point {name}: missing from dv/sva")
            continue
        file, kind = sva[name]
        if kind == "cover property":
            if name not in users:
                rows.append((name, file, "not measured (checker not in any run)"))
                problems.append(f"cover point {name}: not measured")
            elif users[name] == 0:
                rows.append((name, file, "not hit"))
                problems.append(f"cover point {name}: not hit")
            else:
                rows.append((name, file, f"hit {users[name]} times"))
        else:
            if name not in bins:
                rows.append((name, file, "not measured (covergroup not in any run)"))
                problems.append(f"cover point {name}: not measured")
                continue
            hit = sum(1 for count in bins[name].values() if count)
            rows.append((name, file, f"{hit} of {len(bins[name])} bins hit"))
            if hit < len(bins[name]):
                problems.append(f"cover point {name}: {len(bins[name]) - hit} bins not hit")
    return rows


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--root", default=".")
    parser.add_argument("--data", required=True, help="merged coverage.dat")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--plan", required=True, help="test plan with the cover points")
    parser.add_argument("--sva", default="dv/sva")
    parser.add_argument("--report", help="also write the report here")
    parser.add_argument("--unit", action="append", default=[],
                        help="build folder of one unit's coverage runs")
    args = parser.parse_args()

    root = pathlib.Path(args.root).resolve()
    problems = []
    out = []

    run_notes = check_units(args.unit, problems)
    waivers, waiver_problems = read_waivers(root / args.waivers, root)
    problems += waiver_problems

    data = root / args.data
    if data.exists():
        points, seen, instances, users, bins, data_problems = read_data(data, root)
        problems += data_problems
    else:
        points, seen, users, bins = [], set(), collections.Counter(), {}
        instances = collections.Counter()
        problems.append(f"no merged coverage data ({data})")

    figures, missed_lines, missed_branches = measure(points, waivers, problems)

    measured = set(figures)
    for waiver in waivers:
        if waiver.file in measured and not (waiver.points or waiver.lines):
            problems.append(f"waiver {waiver.name()} matches no line or branch")

    # A structural file has toggle points only, so it is elaborated but counts nothing
    sources = sorted(p.relative_to(root).as_posix() for p in (root / "rtl").rglob("*.v"))
    unmeasured = [f for f in sources if is_rtl(f) and f not in seen]
    structural = [f for f in sources if is_rtl(f) and f in seen and f not in measured]
    for file in unmeasured:
        problems.append(f"{file}: no coverage data")

    out.append("RTL line and branch coverage (Verilator)")
    out.append("")
    out.append("Lines    : source lines in the line sets of 'line' and 'branch' points,")
    out.append("           covered when any point naming the line was hit")
    out.append("Branches : 'branch' points (if, else, cond_then, cond_else) and 'line'")
    out.append("           points with comment if, else, elsif or case (case items and")
    out.append("           else-if chains), covered when hit in any instance")
    out.append("Not counted: toggle points, files outside rtl/ and rtl/macros/")
    out.append(f"Target   : {TARGET:.0f} % of lines and of branches, after waivers")
    out.append("")
    out.append("Runs")
    out += ["  " + note for note in run_notes] or ["  none given"]
    out.append("")
    header = (f"{'File':<34} {'hit':>6} {'lines':>6} {'%':>6} {'hit':>6} {'branch':>6}"
              f" {'%':>6} {'wl':>5} {'wb':>5}")
    out.append(header)
    out.append("-" * len(header))
    total = Figures()
    folders = collections.OrderedDict()
    for file in sorted(figures):
        folders.setdefault(file.split("/")[1], []).append(file)
    for folder, files in folders.items():
        subtotal = Figures()
        for file in files:
            out.append(figures[file].row(file))
            subtotal.add(figures[file])
        out.append(subtotal.row(f"  rtl/{folder} (unit)"))
        out.append("")
        total.add(subtotal)
    out.append(total.row("TOTAL"))
    logic = Figures()
    for file in figures:
        if not file.endswith("rom.v"):
            logic.add(figures[file])
    out.append(logic.row("  without constant tables (*rom.v)"))
    out.append("")
    out.append("wl, wb: lines and branches excluded by waivers. The figures without the")
    out.append("constant tables are for information; the target applies to TOTAL.")
    if instances["points"]:
        out.append(f"Counted per instance and build, before merging and without waivers, "
                   f"{instances['hit']} of")
        out.append(f"{instances['points']} RTL line and branch points were hit "
                   f"({100.0 * instances['hit'] / instances['points']:.1f} %, for information).")

    if structural:
        out.append("")
        out.append("RTL files elaborated without a line or branch point (structural)")
        out += ["  " + file for file in structural]

    if unmeasured:
        out.append("")
        out.append("RTL files without coverage data (no run elaborates them)")
        out += ["  " + file for file in unmeasured]

    below = [f for f in sorted(figures)
             if below_target(figures[f].line_percent()) or below_target(figures[f].branch_percent())]
    missing = [f for f in sorted(figures) if missed_lines[f] or missed_branches[f]]
    out.append("")
    out.append("Uncovered lines and branches (line:kind), * marks a file below target")
    if not missing:
        out.append("  none")
    for file in missing:
        out.append(f"{'*' if file in below else ' '} {file}")
        out.append(f"    lines    {ranges(missed_lines[file]) or '-'}")
        labels = " ".join(p.label() for p in missed_branches[file])
        out.append(f"    branches {labels or '-'}")

    out.append("")
    out.append("Waivers")
    if not waivers:
        out.append("  none")
    for waiver in waivers:
        out.append(f"  {waiver.name():<40} {waiver.lines} lines, {waiver.points} branches: "
                   f"{waiver.reason}")

    plan = plan_cover_points(root / args.plan) if (root / args.plan).exists() else []
    if not plan:
        problems.append(f"no cover points found in {args.plan}")
    sva = sva_cover_points(root / args.sva)
    rows = judge_cover_points(plan, sva, users, bins, problems)
    out.append("")
    out.append(f"Cover points of the test plan ({len(plan)})")
    for name, file, status in rows:
        out.append(f"  {name:<16} {file:<22} {status}")
    hit = sum(1 for row in rows if row[2].startswith("hit"))
    out.append(f"  {hit} of {len(plan)} hit")
    extra = sorted(set(sva) - set(plan))
    if extra:
        out.append("  not in the plan: " + " ".join(extra))

    for name, percent in (("line", total.line_percent()), ("branch", total.branch_percent())):
        if percent is None:
            problems.append(f"no RTL {name} was measured")
        elif percent < TARGET:
            problems.append(f"total {name} coverage {percent:.1f} % is below {TARGET:.0f} %")

    out.append("")
    for problem in problems:
        out.append(f"FAIL {problem}")
    out.append(f"coverage: lines {show(total.line_percent())} %, branches "
               f"{show(total.branch_percent())} %, cover points {hit}/{len(plan)}, "
               f"{'FAILED' if problems else 'passed'}")

    text = "\n".join(out) + "\n"
    sys.stdout.write(text)
    if args.report:
        report = root / args.report
        report.parent.mkdir(parents=True, exist_ok=True)
        report.write_text(text)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
