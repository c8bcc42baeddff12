#!/usr/bin/env python3
# =============================================================================
# run_verilator.py : build and run one cocotb test set under Verilator
# =============================================================================

import argparse
import fcntl
import hashlib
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
    parser.add_argument("--shared-build", default="",
                        help="model folder shared by several runs; --build holds the results")
    parser.add_argument("--filter", default="", help="regular expression of test names")
    parser.add_argument("--build-only", action="store_true",
                        help="build the model and run no test")
    parser.add_argument("--build-arg", action="append", default=[],
                        help="further Verilator option, after the defaults")
    parser.add_argument("--public-config", default="",
                        help="Verilator configuration file that names the public signals, "
                             "in place of the runner's --public-flat-rw")
    args = parser.parse_args()

    root = pathlib.Path(args.root)
    run_dir = pathlib.Path(args.build)
    build = pathlib.Path(args.shared_build) if args.shared_build else run_dir
    build.mkdir(parents=True, exist_ok=True)
    if args.build_only:
        run_dir = build
    run_dir.mkdir(parents=True, exist_ok=True)
    results = run_dir / "results.xml"
    if results.exists():
        results.unlink()
    # A crashed run must not leave the previous run's data behind
    if args.coverage and (run_dir / "coverage.dat").exists():
        (run_dir / "coverage.dat").unlink()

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
    # Toggle points are counted nowhere, so they are not built in. The
    # coverage counters make the top level's input evaluation one function
    # that the C++ compiler took over 50 minutes on, so functions are split.
    if args.coverage:
        build_args += ["--coverage-line", "--coverage-user", "--output-split-cfuncs", "2000"]
    build_args += args.build_arg

    # The runner passes its own sys.path to the simulation as PYTHONPATH
    for path in (str(root / "dv" / "model"), str(root / "dv" / "common"), args.unit_dir):
        sys.path.insert(0, path)

    if args.build_jobs > 0:
        runner_module.MAX_PARALLEL_BUILD_JOBS = args.build_jobs

    runner = get_runner("verilator")
    sources = [root / f for f in args.file]

    # The runner makes every signal public, which on a gate netlist keeps each
    # cell's nets in the model and stalls the build. The configuration file
    # then names what the test reads and drives.
    if args.public_config:
        public_config = root / args.public_config
        sources.insert(0, public_config)
        runner_build_command = runner._build_command

        def build_command():
            commands = runner_build_command()
            commands[0] = [a for a in commands[0] if a != "--public-flat-rw"]
            return commands

        runner._build_command = build_command

    # Runs that share a model build it once: the first takes the lock and
    # builds, the others find the same stamp and only run.
    inputs = sources + sorted((root / "rtl" / "include").glob("*")) + [root / f for f in args.flist]
    model = (args.top, sorted(parameters.items()), args.define, build_args,
             [(str(f), f.stat().st_mtime_ns) for f in inputs])
    stamp = hashlib.sha256(repr(model).encode()).hexdigest()
    stamp_file = build / "model.stamp"
    with open(build / "model.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not (args.shared_build and stamp_file.exists()
                and stamp_file.read_text() == stamp):
            stamp_file.unlink(missing_ok=True)
            runner.build(
                sources=sources,
                includes=[root / "rtl" / "include"],
                defines={d: 1 for d in args.define},
                hdl_toplevel=args.top,
                parameters=parameters,
                build_args=build_args,
                build_dir=build,
                always=True,
            )
            stamp_file.write_text(stamp)
        fcntl.flock(lock, fcntl.LOCK_UN)

    if args.build_only:
        return 0

    runner.test(
        hdl_toplevel=args.top,
        hdl_toplevel_lang="verilog",
        test_module=args.module,
        build_dir=build,
        test_dir=run_dir,
        results_xml=str(results),
        seed=args.seed,
        test_filter=args.filter or None,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{args.seed}"],
    )
    return 0


if __name__ == "__main__":
    sys.exit(main())
