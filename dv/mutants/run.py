#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its test
# =============================================================================
"""A mutant is killed when its test fails, the simulator stops on an
assertion, or the testbench's cycle watchdog fires. A failure that shows only
shortfalls listed in dv/known_failures.txt for its test and set is no kill.
A copy that does not build and a line that no longer holds the table's old
text are reported as such and count as neither killed nor survived. A survivor with an equivalence proof in
dv/mutants/eqy/<id>.eqy is settled when that proof passes, and waived
survivors are listed in dv/mutants/waivers.tsv with a reason.

Each step of a row is its own command, so that make can schedule the rows:
prepare makes the copy, simulate and prove write their result into it, and
summary judges the selected rows from those results."""

import argparse
import csv
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "bin"))
from check_results import entries_for, listed, load_known  # noqa: E402
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
PROOFS = ROOT / "dv" / "mutants" / "eqy"
KNOWN = ROOT / "dv" / "known_failures.txt"
WORK = ROOT / "build" / "mutants"
RESULTS = WORK / "results.tsv"
PROOF_RESULTS = WORK / "proofs.tsv"
COPY_ITEMS = ["rtl", "dv", "tools", "Makefile"]


def copy_items():
    """The fixed items and the top folder of every file the Makefile includes."""
    items = list(COPY_ITEMS)
    for line in (ROOT / "Makefile").read_text().splitlines():
        words = line.split()
        if words and words[0] in ("include", "-include", "sinclude"):
            for name in words[1:]:
                top = name.split("/")[0]
                if "$" not in top and top not in items and (ROOT / top).exists():
                    items.append(top)
    return items


def load(path):
    if not path.exists():
        return []
    with path.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def find_row(row_id):
    for row in load(TABLE):
        if row["id"] == row_id:
            return row
    sys.exit(f"row {row_id} is not in {TABLE.relative_to(ROOT)}")


def locate(lines, index, old):
    """Index of the drawn line: at its table position, or, when edits above it
    moved it, the nearest line within 40 that holds exactly the same text."""
    if index < len(lines) and lines[index].strip() == old:
        return index
    near = [i for i, text in enumerate(lines) if text.strip() == old and abs(i - index) <= 40]
    if not near:
        return None
    near.sort(key=lambda i: abs(i - index))
    if len(near) > 1 and abs(near[0] - index) == abs(near[1] - index):
        return None
    return near[0]


def run_group(command, timeout, **options):
    """Runs a command in a process group of its own and ends the whole group
    on a time-out, so that no simulator or prover outlives it."""
    process = subprocess.Popen(command, start_new_session=True, **options)
    try:
        output = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGTERM)
        try:
            process.communicate(timeout=30)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.communicate()
        return None, None
    return process.returncode, output


# -----------------------------------------------------------------------------
# Steps of one row
# -----------------------------------------------------------------------------
def prepare(row):
    work = WORK / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in copy_items():
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, work / item,
                            ignore=shutil.ignore_patterns("__pycache__", "build"))
        else:
            shutil.copy2(source, work / item)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, int(row["line"]) - 1, row["old"])
    if index is None:
        (work / "prepare.result").write_text("line gone\n")
        return
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    (work / "prepare.result").write_text("ready\n")


def judge(work, unit):
    known = load_known(KNOWN)
    runs = sorted(path for path in (work / "build" / "test" / unit).glob("*_*")
                  if not path.name.startswith("model_"))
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
                failed = case.find("failure") is not None or case.find("error") is not None
                entries = entries_for(known, f"{unit}/{case.get('name')}", run)
                if failed and not listed(case, entries):
                    return "killed"
    return "survived" if started else "no build"


def ready(work):
    result = work / "prepare.result"
    return result.exists() and result.read_text().strip() == "ready"


def simulate(row, timeout):
    work = WORK / row["id"]
    if not ready(work):
        return
    words = row["test"].split()
    target, _, selection = words[0].partition(":")
    env = dict(os.environ)
    if selection:
        env["COCOTB_TEST_FILTER"] = selection
    begin = time.monotonic()
    rc, output = run_group(["make", "--no-print-directory", "-C", str(work), target,
                            f"ROOT={work}"] + words[1:],
                           timeout, env=env, stdout=subprocess.PIPE,
                           stderr=subprocess.STDOUT, text=True)
    seconds = round(time.monotonic() - begin)
    if rc is None:
        # A wall-clock time-out is no kill; the testbench's watchdog would be one
        result = "survived (time-out)"
    else:
        (work / "simulate.log").write_text(output[0])
        result = judge(work, target.removeprefix("test-"))
    (work / "simulate.result").write_text(f"{result}\n")
    print(f"mutant {row['id']} simulation: {result} ({seconds} s)", flush=True)


def prove(row, jobs, timeout):
    """Runs the row's equivalence proof on the prepared copy. Only a proof that
    ends in PASS counts; a failure, an unknown result or a time-out does not."""
    work = WORK / row["id"]
    if not ready(work):
        return
    config = PROOFS / f"{row['id']}.eqy"
    workdir = work / "eqy"
    begin = time.monotonic()
    rc, output = run_group(["eqy", "-f", "-j", str(jobs), "-d", str(workdir), str(config)],
                           timeout, cwd=ROOT, stdout=subprocess.PIPE,
                           stderr=subprocess.STDOUT, text=True)
    seconds = round(time.monotonic() - begin)
    if rc is None:
        result = "proof timed out"
    else:
        (work / "eqy.log").write_text(output[0])
        passed = rc == 0 and (workdir / "PASS").exists()
        result = "proved equivalent" if passed else "proof failed"
    (work / "prove.result").write_text(f"{result}\n")
    print(f"mutant {row['id']} proof: {result} ({seconds} s)", flush=True)


# -----------------------------------------------------------------------------
# Verdict over the selected rows
# -----------------------------------------------------------------------------
def read_result(work, step):
    path = work / f"{step}.result"
    return path.read_text().strip() if path.exists() else None


def verdict(row, waived):
    """The row's result and a note where the proof and the test disagree."""
    work = WORK / row["id"]
    prepared = read_result(work, "prepare")
    if prepared is None:
        return "not run", ""
    if prepared != "ready":
        return prepared, ""
    result = read_result(work, "simulate") or "not run"
    proof = read_result(work, "prove")
    has_proof = (PROOFS / f"{row['id']}.eqy").exists()
    note = ""
    if result == "killed" and proof == "proved equivalent":
        note = "proof passed, but the test killed it"
    if result == "survived" and has_proof:
        proof = proof or "proof not run"
        result = proof if proof == "proved equivalent" else f"survived ({proof})"
    if result.startswith("survived") and row["id"] in waived:
        result = "waived"
    return result, note


def summary(rows, proofs_only):
    waived = {row["id"]: row["reason"] for row in load(WAIVERS)}
    outcome = {}
    for row in rows:
        if proofs_only:
            result = read_result(WORK / row["id"], "prove") or "proof not run"
            if read_result(WORK / row["id"], "prepare") == "line gone":
                result = "line gone"
            note = ""
        else:
            result, note = verdict(row, waived)
        outcome[row["id"]] = result
        print(f"{row['id']:>3} {row['unit']:<8} {row['class']:<8} {result:<22} "
              f"{row['file']}:{row['line']} {row['operator']}"
              + (f"  NOTE: {note}" if note else ""))

    path = PROOF_RESULTS if proofs_only else RESULTS
    path.parent.mkdir(parents=True, exist_ok=True)
    with path.open("w") as handle:
        handle.write("id\tresult\n")
        handle.writelines(f"{i}\t{r}\n" for i, r in outcome.items())

    if proofs_only:
        failed = [i for i, r in outcome.items() if r != "proved equivalent"]
        print(f"{len(outcome) - len(failed)} proved, {len(failed)} not proved")
        return 1 if failed else 0

    survived = [i for i, r in outcome.items() if r.startswith("survived")]
    broken = [i for i, r in outcome.items() if r in ("no build", "line gone", "not run")]
    killed = sum(r == "killed" for r in outcome.values())
    proved = sum(r == "proved equivalent" for r in outcome.values())
    print(f"{killed} killed, {proved} proved equivalent, "
          f"{sum(r == 'waived' for r in outcome.values())} waived, "
          f"{len(survived)} survived, {len(broken)} not judged")
    return 1 if survived or broken else 0


def select(units, proofs_only):
    rows = load(TABLE)
    wanted = set(units.replace(",", " ").split())
    if wanted:
        rows = [row for row in rows if row["unit"] in wanted]
    if proofs_only:
        rows = [row for row in rows if (PROOFS / f"{row['id']}.eqy").exists()]
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("step", choices=["prepare", "simulate", "prove", "summary"])
    parser.add_argument("row", nargs="?", default="", help="row id, except for summary")
    parser.add_argument("--units", default="",
                        help="summary: units to judge, separated by commas or spaces")
    parser.add_argument("--proofs", action="store_true",
                        help="summary: judge the equivalence proofs alone")
    parser.add_argument("--timeout", type=int, default=900,
                        help="seconds for one simulation or one equivalence run")
    parser.add_argument("--jobs", type=int, default=1,
                        help="parallel proof jobs inside one equivalence run")
    args = parser.parse_args()

    if args.step == "summary":
        rows = select(args.units, args.proofs)
        if not rows:
            print("no mutant rows selected")
            return 1
        return summary(rows, args.proofs)

    if not args.row:
        parser.error(f"{args.step} needs a row id")
    row = find_row(args.row)
    if args.step == "prepare":
        prepare(row)
    elif args.step == "simulate":
        simulate(row, args.timeout)
    else:
        prove(row, args.jobs, args.timeout)
    return 0


if __name__ == "__main__":
    sys.exit(main())
