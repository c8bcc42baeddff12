#!/usr/bin/env python3
# =============================================================================
# summary.py : closing count over every unit's results
# =============================================================================

import argparse
import pathlib
import sys

from check_results import judge, load_known

ROOT = pathlib.Path(__file__).resolve().parents[2]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--fail-pattern", default="",
                        help="log text that marks a failed assertion")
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
            run_passed, run_known, problems, _ = judge(run, unit, known, args.fail_pattern)
            passed += run_passed
            known_failed += run_known
            failed += len(problems)
            for problem in problems:
                print(f"{unit}/{problem}")
    if known_failed:
        print(f"{known_failed} known issues failed as listed in dv/known_failures.txt")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
