#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its test
# =============================================================================
"""A mutant is killed when its test fails, the simulator stops on an
assertion, or the testbench's cycle watchdog fires. A failure listed in
dv/known_failures.txt is no kill. A copy that does not build and a line that
no longer holds the table's old text are reported as such and count as neither
killed nor survived. A survivor with an equivalence proof in
dv/mutants/eqy/<id>.eqy is settled when that proof passes, and waived
survivors are listed in dv/mutants/waivers.tsv with a reason. --prove runs the
proofs alone."""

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
PROOFS = ROOT / "dv" / "mutants" / "eqy"
KNOWN = ROOT / "dv" / "known_failures.txt"
RESULTS = ROOT / "build" / "mutants" / "results.tsv"
PROOF_RESULTS = ROOT / "build" / "mutants" / "proofs.tsv"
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


def prepare(row, work):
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
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def known_failures(unit):
    names = set()
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            name = line.split("#")[0].strip().split(" ")[0]
            if name.startswith(unit + "/"):
                names.add(name.partition("/")[2])
    return names


def judge(work, unit):
    known = known_failures(unit)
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
                if case.get("name") in known:
                    continue
                if case.find("failure") is not None or case.find("error") is not None:
                    return "killed"
    return "survived" if started else "no build"


def prove(row, work, jobs, timeout):
    """Runs the row's equivalence proof on the prepared copy. Only a proof that
    ends in PASS counts; a failure, an unknown result or a time-out does not."""
    config = PROOFS / f"{row['id']}.eqy"
    workdir = work / "eqy"
    try:
        done = subprocess.run(["eqy", "-f", "-j", str(jobs), "-d", str(workdir), str(config)],
                              cwd=ROOT, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "proof timed out"
    (work / "eqy.log").write_text(done.stdout + done.stderr)
    if done.returncode == 0 and (workdir / "PASS").exists():
        return "proved equivalent"
    return "proof failed"


def prove_one(row, jobs, timeout):
    work = ROOT / "build" / "mutants" / row["id"]
    if not prepare(row, work):
        return row, "line gone"
    return row, prove(row, work, jobs, timeout)


def run_one(row, timeout, eqy_jobs, eqy_timeout):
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
    result = judge(work, target.removeprefix("test-"))
    if result == "survived" and (PROOFS / f"{row['id']}.eqy").exists():
        proof = prove(row, work, eqy_jobs, eqy_timeout)
        result = proof if proof == "proved equivalent" else f"survived ({proof})"
    return row, result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="",
                        help="units to run, separated by commas or spaces")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--eqy-jobs", type=int, default=1,
                        help="parallel proof jobs inside one equivalence run")
    parser.add_argument("--eqy-timeout", type=int, default=600,
                        help="seconds for one equivalence run")
    parser.add_argument("--prove", action="store_true",
                        help="run the equivalence proofs only, one after another")
    args = parser.parse_args()

    rows = load(TABLE)
    wanted = set(args.units.replace(",", " ").split())
    if wanted:
        rows = [row for row in rows if row["unit"] in wanted]
    if args.prove:
        rows = [row for row in rows if (PROOFS / f"{row['id']}.eqy").exists()]
    if not rows:
        print("no mutant rows selected")
        return 1
    waived = {row["id"]: row["reason"] for row in load(WAIVERS)}

    outcome = {}
    with concurrent.futures.ThreadPoolExecutor(1 if args.prove else args.jobs) as pool:
        if args.prove:
            work = pool.map(lambda r: prove_one(r, args.eqy_jobs, args.eqy_timeout), rows)
        else:
            work = pool.map(lambda r: run_one(r, args.timeout, args.eqy_jobs, args.eqy_timeout),
                            rows)
        for row, result in work:
            if result.startswith("survived") and row["id"] in waived:
                result = "waived"
            outcome[row["id"]] = result
            print(f"{row['id']:>3} {row['unit']:<8} {row['class']:<8} {result:<22} "
                  f"{row['file']}:{row['line']} {row['operator']}", flush=True)

    summary = PROOF_RESULTS if args.prove else RESULTS
    summary.parent.mkdir(parents=True, exist_ok=True)
    with summary.open("w") as handle:
        handle.write("id\tresult\n")
        handle.writelines(f"{i}\t{r}\n" for i, r in outcome.items())

    if args.prove:
        failed = [i for i, r in outcome.items() if r != "proved equivalent"]
        print(f"{len(outcome) - len(failed)} proved, {len(failed)} not proved")
        return 1 if failed else 0

    survived = [i for i, r in outcome.items() if r.startswith("survived")]
    broken = [i for i, r in outcome.items() if r in ("no build", "line gone")]
    killed = sum(r == "killed" for r in outcome.values())
    proved = sum(r == "proved equivalent" for r in outcome.values())
    print(f"{killed} killed, {proved} proved equivalent, "
          f"{sum(r == 'waived' for r in outcome.values())} waived, "
          f"{len(survived)} survived, {len(broken)} not judged")
    return 1 if survived or broken else 0


if __name__ == "__main__":
    sys.exit(main())
