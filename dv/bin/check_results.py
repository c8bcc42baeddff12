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
        path = pathlib.Path(result)
        run = path.parent.name
        if not path.exists():
            rc = path.parent / "sim.rc"
            problems.append(f"{run}: no results file (simulator exit "
                            f"{rc.read_text().strip() if rc.exists() else 'unknown'}, "
                            f"see {path.parent / 'sim.log'})")
            continue
        rc = path.parent / "sim.rc"
        if rc.exists() and rc.read_text().strip() != "0":
            problems.append(f"{run}: simulator exit {rc.read_text().strip()} "
                            f"(assertion or error, see {path.parent / 'sim.log'})")
        log = path.parent / "sim.log"
        if args.fail_pattern and log.exists() and args.fail_pattern in log.read_text(errors="replace"):
            problems.append(f"{run}: a concurrent assertion failed (see {log})")
        cases = ET.parse(path).getroot().iter("testcase")
        count = 0
        for case in cases:
            count += 1
            name = f"{args.unit}/{case.get('name')}"
            bad = case.find("failure") is not None or case.find("error") is not None
            if not bad:
                passed += 1
                if name in known:
                    print(f"NOTE {run}: {name} is listed as a known issue but passed")
            elif name in known:
                known_failed += 1
                print(f"KNOWN ISSUE {run}: {name}: {known[name]}")
            else:
                problems.append(f"{run}: {name} failed")
        if count == 0:
            problems.append(f"{run}: results file holds no test case")

    for problem in problems:
        print(f"FAIL {problem}")
    print(f"{args.unit}: {passed} passed, {len(problems)} failed, "
          f"{known_failed} known issues")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
