#!/usr/bin/env python3
# =============================================================================
# check_results.py : judge cocotb results files against known issues
# =============================================================================
"""Fails when a results file is missing, holds no test case, or reports a
failure that dv/known_failures.txt does not list for its test and set."""

import argparse
import pathlib
import re
import sys
import xml.etree.ElementTree as ET
from dataclasses import dataclass

ROOT = pathlib.Path(__file__).resolve().parents[2]
KNOWN = ROOT / "dv" / "known_failures.txt"

ENTRY = re.compile(r"^(?P<name>\S+/\S+)\s+(?P<sets>\S+)\s+/(?P<text>.+?)/\s+(?P<reason>\S.*)$")


@dataclass
class Known:
    sets: tuple
    text: re.Pattern
    reason: str
    line: int

    def covers(self, run_set):
        return any(run_set == s or run_set.startswith(s + "_") for s in self.sets)


# -----------------------------------------------------------------------------
# Known failures
# -----------------------------------------------------------------------------


def load_known(path=KNOWN):
    """Listed shortfalls by unit/test. A line that does not parse is an error."""
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = ENTRY.match(line)
        if match is None:
            raise SystemExit(f"{path.name}:{number}: not of the form "
                             "'unit/test set[,set] /text/ reason'")
        try:
            text = re.compile(match["text"])
        except re.error as error:
            raise SystemExit(f"{path.name}:{number}: text /{match['text']}/: {error}")
        known.setdefault(match["name"], []).append(
            Known(tuple(match["sets"].split(",")), text, match["reason"], number))
    return known


def run_set(run_dir):
    """Parameter set of a run folder <simulator>_<set>[_<part>], without the simulator."""
    _, _, rest = run_dir.name.partition("_")
    return rest


def shortfalls(element):
    """Lines of a failure message, without the explanation that pytest adds."""
    lines = []
    for line in (element.get("message") or "").splitlines():
        if line.startswith("assert "):
            break
        if line.strip():
            lines.append(line.strip())
    return lines


def unlisted(lines, entries):
    return [line for line in lines if not any(e.text.fullmatch(line) for e in entries)]


def entries_for(known, name, run_dir):
    return [e for e in known.get(name, []) if e.covers(run_set(run_dir))]


def listed(case, entries):
    """True when a failed test case shows listed shortfalls and nothing else."""
    failure = case.find("failure")
    if failure is None or case.find("error") is not None or not entries:
        return False
    lines = shortfalls(failure)
    return bool(lines) and not unlisted(lines, entries)


# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------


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
        entries = entries_for(known, name, run_dir)
        failure = case.find("failure")
        error = case.find("error")
        if failure is None and error is None:
            passed += 1
            if entries:
                notes.append(f"NOTE {run}: {name} is listed as a known issue but passed")
        elif listed(case, entries):
            known_failed += 1
            for line in shortfalls(failure):
                reason = next(e.reason for e in entries if e.text.fullmatch(line))
                notes.append(f"KNOWN ISSUE {run}: {name}: {line} ({reason})")
        elif error is not None:
            problems.append(f"{run}: {name} ended in an error")
        elif not shortfalls(failure):
            problems.append(f"{run}: {name} failed without a message")
        else:
            rest = unlisted(shortfalls(failure), entries)
            problems.append(f"{run}: {name} failed: " + "; ".join(rest))
    if count == 0:
        problems.append(f"{run}: results file holds no test case")
    return passed, known_failed, problems, notes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--fail-pattern", default="",
                        help="log text that marks a failed assertion")
    parser.add_argument("--known", default=str(KNOWN), help="list of known failures")
    parser.add_argument("results", nargs="+")
    args = parser.parse_args()

    known = load_known(pathlib.Path(args.known))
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
