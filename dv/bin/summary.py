#!/usr/bin/env python3
# =============================================================================
# summary.py : closing count over every unit's results
# =============================================================================

import argparse
import pathlib
import sys
import xml.etree.ElementTree as ET

from check_results import load_known

ROOT = pathlib.Path(__file__).resolve().parents[2]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    known = load_known()
    passed = failed = known_failed = 0
    for entry in args.units:
        unit, _, sim = entry.partition("@")
        runs = sorted((ROOT / "build" / "test" / unit).glob(f"{sim or args.sim}_*"))
        if not runs:
            print(f"{unit}: no run found")
            failed += 1
        for run in runs:
            results = run / "results.xml"
            rc = run / "sim.rc"
            if rc.exists() and rc.read_text().strip() != "0":
                print(f"{unit}/{run.name}: simulator stopped on an assertion or error")
                failed += 1
            if not results.exists():
                print(f"{unit}/{run.name}: no results file")
                failed += 1
                continue
            for case in ET.parse(results).getroot().iter("testcase"):
                bad = case.find("failure") is not None or case.find("error") is not None
                if bad and f"{unit}/{case.get('name')}" in known:
                    known_failed += 1
                elif bad:
                    failed += 1
                else:
                    passed += 1
    if known_failed:
        print(f"{known_failed} known issues failed as listed in dv/known_failures.txt")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
