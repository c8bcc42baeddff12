#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its test
# =============================================================================
"""A mutant is killed when its test fails, the simulator stops on an
assertion, or the testbench's cycle watchdog fires. A copy that does not build
and a line that no longer holds the table's old text are reported as such and
count as neither killed nor survived. Waived survivors are listed in
dv/mutants/waivers.tsv with a reason."""

import argparse
import concurrent.futures
import csv
import os
import pathlib
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ET

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
COPY_ITEMS = ["rtl", "dv", "tools", "Makefile"]


def load(path):
    if not path.exists():
        return []
    with path.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def prepare(row, work):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in COPY_ITEMS:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, work / item,
                            ignore=shutil.ignore_patterns("__pycache__", "build"))
        else:
            shutil.copy2(source, work / item)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def judge(work, unit):
    runs = sorted((work / "build" / "test" / unit).glob("*_*"))
    if not runs:
        return "no build"
    started = False
    for run in runs:
        results = run / "results.xml"
        log = run / "sim.log"
        rc = run / "sim.rc"
        text = log.read_text(errors="replace") if log.exists() else ""
        if "Running tests" in text or results.exists():
            started = True
        if rc.exists() and rc.read_text().strip() not in ("", "0") and started:
            return "killed"
        if results.exists():
            for case in ET.parse(results).getroot().iter("testcase"):
                if case.find("failure") is not None or case.find("error") is not None:
                    return "killed"
    return "survived" if started else "no build"


def run_one(row, timeout):
    work = ROOT / "build" / "mutants" / row["id"]
    if not prepare(row, work):
        return row, "line gone"
    words = row["test"].split()
    target, _, selection = words[0].partition(":")
    env = dict(os.environ)
    if selection:
        env["COCOTB_TEST_FILTER"] = selection
    try:
        subprocess.run(["make", "--no-print-directory", "-C", str(work), target,
                        f"ROOT={work}"] + words[1:], env=env, capture_output=True,
                       timeout=timeout)
    except subprocess.TimeoutExpired:
        # A wall-clock time-out is no kill; the testbench's watchdog would be one
        return row, "survived (time-out)"
    return row, judge(work, target.removeprefix("test-"))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="comma-separated units to run")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    rows = load(TABLE)
    if args.units:
        wanted = set(args.units.split(","))
        rows = [row for row in rows if row["unit"] in wanted]
    if not rows:
        print("no mutant rows selected")
        return 1
    waived = {row["id"]: row["reason"] for row in load(WAIVERS)}

    outcome = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for row, result in pool.map(lambda r: run_one(r, args.timeout), rows):
            outcome[row["id"]] = result
            print(f"{row['id']:>3} {row['unit']:<8} {row['class']:<8} {result:<10} "
                  f"{row['file']}:{row['line']} {row['operator']}")

    survived = [i for i, r in outcome.items() if r.startswith("survived") and i not in waived]
    broken = [i for i, r in outcome.items() if r in ("no build", "line gone")]
    killed = sum(r == "killed" for r in outcome.values())
    print(f"{killed} killed, {len(survived)} survived, "
          f"{sum(i in waived for i in outcome)} waived, {len(broken)} not judged")
    return 1 if survived or broken else 0


if __name__ == "__main__":
    sys.exit(main())
