#!/usr/bin/env python3
# =============================================================================
# check_results.py : judge cocotb results files against known issues
# =============================================================================
"""Fails when a results file is missing, holds no test case, or reports a
failure that is not listed in dv/known_failures.txt."""

import argparse
import pathlib
import sys
import xml.etree.ElementTree as ET

ROOT = pathlib.Path(__file__).resolve().parents[2]


def load_known():
    known = {}
    path = ROOT / "dv" / "known_failures.txt"
    if not path.exists():
        return known
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()
    return known


def judge(run_dir, unit, known, fail_pattern=""):
    """Counts of one run folder: (passed, known failures, problems, notes)."""
    run = run_dir.name
    results = run_dir / "results.xml"
    rc_file = run_dir / "sim.rc"
    log = run_dir / "sim.log"
    rc = rc_file.read_text().strip() if rc_file.exists() else None
    passed = known_failed = 0
    problems = []
    notes = []

    if not results.exists():
        problems.append(f"{run}: no results file (simulator exit {rc or 'unknown'}, "
                        f"see {log})")
        return passed, known_failed, problems, notes
    if rc not in (None, "0"):
        problems.append(f"{run}: simulator exit {rc} (assertion or error, see {log})")
    if fail_pattern and log.exists() and fail_pattern in log.read_text(errors="replace"):
        problems.append(f"{run}: a concurrent assertion failed (see {log})")

    count = 0
    for case in ET.parse(results).getroot().iter("testcase"):
        count += 1
        name = f"{unit}/{case.get('name')}"
        bad = case.find("failure") is not None or case.find("error") is not None
        if not bad:
            passed += 1
            if name in known:
                notes.append(f"NOTE {run}: {name} is listed as a known issue but passed")
        elif name in known:
            known_failed += 1
            notes.append(f"KNOWN ISSUE {run}: {name}: {known[name]}")
        else:
            problems.append(f"{run}: {name} failed")
    if count == 0:
        problems.append(f"{run}: results file holds no test case")
    return passed, known_failed, problems, notes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--fail-pattern", default="",
                        help="log text that marks a failed assertion")
    parser.add_argument("results", nargs="+")
    args = parser.parse_args()

    known = load_known()
    passed = known_failed = 0
    problems = []
    for result in args.results:
        run_passed, run_known, run_problems, notes = judge(
            pathlib.Path(result).parent, args.unit, known, args.fail_pattern)
        passed += run_passed
        known_failed += run_known
        problems += run_problems
        for note in notes:
            print(note)

    for problem in problems:
        print(f"FAIL {problem}")
    print(f"{args.unit}: {passed} passed, {len(problems)} failed, "
          f"{known_failed} known issues")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
