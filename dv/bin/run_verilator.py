#!/usr/bin/env python3
# =============================================================================
# run_verilator.py : build and run one cocotb test set under Verilator
# =============================================================================

import argparse
import pathlib
import sys

import cocotb_tools.runner as runner_module
from cocotb_tools.runner import get_runner


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--module", required=True)
    parser.add_argument("--unit-dir", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--file", action="append", default=[])
    parser.add_argument("--flist", action="append", default=[])
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--build-jobs", type=int, default=0,
                        help="C++ compile jobs (0 keeps the runner's own count)")
    args = parser.parse_args()

    root = pathlib.Path(args.root)
    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    results = build / "results.xml"
    if results.exists():
        results.unlink()
    # A crashed run must not leave the previous run's data behind
    if args.coverage and (build / "coverage.dat").exists():
        (build / "coverage.dat").unlink()

    parameters = dict(p.split("=", 1) for p in args.param)
    build_args = [
        "--assert",
        "--timing",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "-O2",
    ]
    for flist in args.flist:
        build_args += ["-F", str(root / flist)]
    if args.coverage:
        build_args += ["--coverage-line", "--coverage-toggle", "--coverage-user"]

    # The runner passes its own sys.path to the simulation as PYTHONPATH
    for path in (str(root / "dv" / "model"), str(root / "dv" / "common"), args.unit_dir):
        sys.path.insert(0, path)

    if args.build_jobs > 0:
        runner_module.MAX_PARALLEL_BUILD_JOBS = args.build_jobs

    runner = get_runner("verilator")
    runner.build(
        sources=[root / f for f in args.file],
        includes=[root / "rtl" / "include"],
        defines={d: 1 for d in args.define},
        hdl_toplevel=args.top,
        parameters=parameters,
        build_args=build_args,
        build_dir=build,
        always=True,
    )
    runner.test(
        hdl_toplevel=args.top,
        test_module=args.module,
        build_dir=build,
        test_dir=build,
        results_xml=str(results),
        seed=args.seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{args.seed}"],
    )
    return 0


if __name__ == "__main__":
    sys.exit(main())
